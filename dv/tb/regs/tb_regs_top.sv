// tb: regs_chain_top bench. The whole fabric, ori_noc_edge (Hub = 0, XY routing) or
// ori_noc_hub (Hub = 1), reached only over its APB4 port in clk_cfg (100 MHz); clk_noc
// 500 MHz, endpoint clocks 400 MHz. The AXI ports are idle (no manager request, no
// subordinate response). The router placement (MI, SI or none) and the expected
// configuration readback are typed here from the architecture's configuration table; the
// reset address map is the configuration's (ori_cfg_pkg), to which the AXI network interface
// specification resets the regions. ori_tb_top_test runs the steps. A watchdog ends a hung
// run with TEST FAILED.
// The test layout names every bench's top module tb (--top-module tb).
/* verilator lint_off DECLFILENAME */
module tb #(
    parameter bit Hub = 1'b0
);

  localparam ori_pkg::cfg_t Cfg = Hub ? ori_cfg_pkg::HubCfg : ori_cfg_pkg::EdgeCfg;
  localparam int unsigned N = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned NumMi = ori_pkg::num_mi(Cfg);
  localparam int unsigned NumSi = ori_pkg::num_si(Cfg);
  localparam int unsigned WatchdogNs = 20000000;
  localparam int unsigned ResetNs = 200;

  logic             clk_noc;
  logic             clk_cfg;
  logic             clk_ep;
  // One reset for every domain: asynchronous in the fabric, sampled at clock edges by the APB
  // manager while it waits for the end of reset.
  /* verilator lint_off SYNCASYNCNET */
  logic             rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [NumEp-1:0] clk_ep_vec;
  logic [NumEp-1:0] rst_ep_n;

  initial begin
    clk_noc = 1'b0;
    clk_cfg = 1'b0;
    clk_ep  = 1'b0;
  end

  always #1ns clk_noc = ~clk_noc;
  always #5ns clk_cfg = ~clk_cfg;
  always #1.25ns clk_ep = ~clk_ep;

  assign clk_ep_vec = {NumEp{clk_ep}};
  assign rst_ep_n   = {NumEp{rst_n}};

  ori_apb_if u_apb (
      .clk_i (clk_cfg),
      .rst_ni(rst_n)
  );

  if (Hub) begin : g_hub
    ori_hub_types_pkg::apb_req_t             apb_req;
    ori_hub_types_pkg::apb_rsp_t             apb_rsp;
    ori_hub_types_pkg::axi_req_t [NumMi-1:0] mi_req;
    // The AXI ports are idle: their outputs are not observed.
    /* verilator lint_off UNUSEDSIGNAL */
    ori_hub_types_pkg::axi_rsp_t [NumMi-1:0] mi_rsp;
    ori_hub_types_pkg::axi_req_t [NumSi-1:0] si_req;
    // Interrupt outputs (reliability specification): not checked by this bench.
    logic                                    irq_error;
    logic                                    irq_timeout;
    /* verilator lint_on UNUSEDSIGNAL */
    ori_hub_types_pkg::axi_rsp_t [NumSi-1:0] si_rsp;

    assign mi_req = '0;
    assign si_rsp = '0;

    ori_apb_if_adapter #(
        .AddrW    (ori_hub_types_pkg::ApbAddrW),
        .apb_req_t(ori_hub_types_pkg::apb_req_t),
        .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
    ) u_adapt (
        .bus      (u_apb),
        .apb_req_o(apb_req),
        .apb_rsp_i(apb_rsp)
    );

    ori_noc_hub u_dut (
        .clk_noc_i    (clk_noc),
        .rst_noc_ni   (rst_n),
        .clk_cfg_i    (clk_cfg),
        .rst_cfg_ni   (rst_n),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .clk_ep_i     (clk_ep_vec),
        .rst_ep_ni    (rst_ep_n),
        .mi_req_i     (mi_req),
        .mi_rsp_o     (mi_rsp),
        .si_req_o     (si_req),
        .si_rsp_i     (si_rsp),
        .qreq_i       ('0),
        .qack_o       (),
        .scan_mode_i  (1'b0),
        .scan_en_i    (1'b0),
        .irq_error_o  (irq_error),
        .irq_timeout_o(irq_timeout)
    );
  end else begin : g_edge
    ori_edge_types_pkg::apb_req_t             apb_req;
    ori_edge_types_pkg::apb_rsp_t             apb_rsp;
    ori_edge_types_pkg::axi_req_t [NumMi-1:0] mi_req;
    // The AXI ports are idle: their outputs are not observed.
    /* verilator lint_off UNUSEDSIGNAL */
    ori_edge_types_pkg::axi_rsp_t [NumMi-1:0] mi_rsp;
    ori_edge_types_pkg::axi_req_t [NumSi-1:0] si_req;
    // Interrupt outputs (reliability specification): not checked by this bench.
    logic                                     irq_error;
    logic                                     irq_timeout;
    /* verilator lint_on UNUSEDSIGNAL */
    ori_edge_types_pkg::axi_rsp_t [NumSi-1:0] si_rsp;

    assign mi_req = '0;
    assign si_rsp = '0;

    ori_apb_if_adapter #(
        .AddrW    (ori_edge_types_pkg::ApbAddrW),
        .apb_req_t(ori_edge_types_pkg::apb_req_t),
        .apb_rsp_t(ori_edge_types_pkg::apb_rsp_t)
    ) u_adapt (
        .bus      (u_apb),
        .apb_req_o(apb_req),
        .apb_rsp_i(apb_rsp)
    );

    ori_noc_edge #(
        .RouteYx(1'b0)
    ) u_dut (
        .clk_noc_i    (clk_noc),
        .rst_noc_ni   (rst_n),
        .clk_cfg_i    (clk_cfg),
        .rst_cfg_ni   (rst_n),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .clk_ep_i     (clk_ep_vec),
        .rst_ep_ni    (rst_ep_n),
        .mi_req_i     (mi_req),
        .mi_rsp_o     (mi_rsp),
        .si_req_o     (si_req),
        .si_rsp_i     (si_rsp),
        .qreq_i       ('0),
        .qack_o       (),
        .scan_mode_i  (1'b0),
        .scan_en_i    (1'b0),
        .irq_error_o  (irq_error),
        .irq_timeout_o(irq_timeout)
    );
  end

  // Architecture, "Configurations and parameters": 0 no endpoint, 1 MI, 2 SI.
  function automatic int unsigned router_kind(int unsigned r);
    if (Hub) begin
      unique case (r)
        1, 2, 5: return 1;
        3, 6, 7: return 2;
        default: return 0;
      endcase
    end
    return (r < 8) ? 1 : 2;
  endfunction

  // A falling edge before the first clock edge resets every flop asynchronously, whatever
  // the random initial state.
  initial begin
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    #(ResetNs * 1ns);
    rst_n = 1'b1;
  end

  initial begin : main
    ori_tb_regs_pkg::ori_tb_cfg_expect_t exp;
    ori_apb_agent_pkg::ori_apb_manager   mgr;
    ori_tb_regs_pkg::ori_tb_top_test     test;
    if (Hub) begin
      exp = '{
          topo: 2,
          routing: 2,
          routers: 8,
          mesh_x: 2,
          mesh_y: 2,
          flit_w: 32,
          axi_data_w: 32,
          vc_depth: 4,
          ring_size: 4,
          ep: 6,
          mi: 3,
          si: 3
      };
    end else begin
      exp = '{
          topo: 0,
          routing: 0,
          routers: 16,
          mesh_x: 4,
          mesh_y: 4,
          flit_w: 64,
          axi_data_w: 64,
          vc_depth: 6,
          ring_size: 0,
          ep: 16,
          mi: 8,
          si: 8
      };
    end
    mgr = new("apb", u_apb);
    mgr.max_wait = 200;
    test = new(Hub ? "regs_chain_top_hub" : "regs_chain_top_edge", mgr, Hub ? 2 : 0, N, Hub, exp);
    for (int unsigned r = 0; r < N; r++) test.kind[r] = router_kind(r);
    for (int unsigned i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      test.reset_base[i]  = Cfg.addr_map[i].base[31:0];
      test.reset_limit[i] = Cfg.addr_map[i].limit[31:0];
      test.reset_ctrl[i]  = {Cfg.addr_map[i].enable, 26'h0, Cfg.addr_map[i].dest};
    end
    mgr.wait_reset();
    // Let the fabric's reset synchronizers release both domains.
    mgr.idle(20);
    test.run();
    ori_tb_util_pkg::ori_tb_finish(test.errors);
  end

  initial begin : watchdog
    #(WatchdogNs * 1ns);
    $error("watchdog: the test did not end within %0d ns", WatchdogNs);
    $display("TEST FAILED");
    $finish;
  end

endmodule
