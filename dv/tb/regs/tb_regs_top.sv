// tb: regs_chain_top bench. The whole fabric, ori_noc_edge (Hub = 0, XY routing) or
// ori_noc_hub (Hub = 1), reached only over its APB4 port in clk_cfg (100 MHz); clk_noc
// 500 MHz, endpoint clocks 400 MHz. The AXI ports are idle (no manager request, no
// subordinate response). The router placement (MI, SI or none) and the expected
// configuration readback come from the architecture's configuration table as typed in
// ori_tb_regs_pkg; the reset address map is the configuration's (ori_cfg_pkg), to which the
// AXI network interface specification resets the regions. ori_tb_top_test runs the steps. A
// watchdog ends a hung run with TEST FAILED.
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

  // The fabric of one configuration, reached over its APB4 port; the AXI ports are idle (no
  // manager request, no subordinate response) and their outputs and the interrupts (checked
  // by the reliability tests) are not observed. Written once for both configuration tops,
  // whose ports have the same names; types_pkg holds the configuration's bundles.
  `define ORI_TB_REGS_FABRIC(types_pkg, top_module) \
    types_pkg::apb_req_t             apb_req;                                              \
    types_pkg::apb_rsp_t             apb_rsp;                                              \
    types_pkg::axi_req_t [NumMi-1:0] mi_req;                                               \
    /* verilator lint_off UNUSEDSIGNAL */                                                  \
    types_pkg::axi_rsp_t [NumMi-1:0] mi_rsp;                                               \
    types_pkg::axi_req_t [NumSi-1:0] si_req;                                               \
    logic                            irq_error;                                            \
    logic                            irq_timeout;                                          \
    /* verilator lint_on UNUSEDSIGNAL */                                                   \
    types_pkg::axi_rsp_t [NumSi-1:0] si_rsp;                                               \
    assign mi_req = '0;                                                                    \
    assign si_rsp = '0;                                                                    \
    ori_apb_if_adapter #(                                                                  \
        .AddrW    (types_pkg::ApbAddrW),                                                   \
        .apb_req_t(types_pkg::apb_req_t),                                                  \
        .apb_rsp_t(types_pkg::apb_rsp_t)                                                   \
    ) u_adapt (                                                                            \
        .bus      (u_apb),                                                                 \
        .apb_req_o(apb_req),                                                               \
        .apb_rsp_i(apb_rsp)                                                                \
    );                                                                                     \
    top_module u_dut (                                                                     \
        .clk_noc_i    (clk_noc),                                                           \
        .rst_noc_ni   (rst_n),                                                             \
        .clk_cfg_i    (clk_cfg),                                                           \
        .rst_cfg_ni   (rst_n),                                                             \
        .apb_req_i    (apb_req),                                                           \
        .apb_rsp_o    (apb_rsp),                                                           \
        .clk_ep_i     (clk_ep_vec),                                                        \
        .rst_ep_ni    (rst_ep_n),                                                          \
        .mi_req_i     (mi_req),                                                            \
        .mi_rsp_o     (mi_rsp),                                                            \
        .si_req_o     (si_req),                                                            \
        .si_rsp_i     (si_rsp),                                                            \
        .qreq_i       ('0),                                                                \
        .qack_o       (),                                                                  \
        .scan_mode_i  (1'b0),                                                              \
        .scan_en_i    (1'b0),                                                              \
        .irq_error_o  (irq_error),                                                         \
        .irq_timeout_o(irq_timeout)                                                        \
    );

  if (Hub) begin : g_hub
    `ORI_TB_REGS_FABRIC(ori_hub_types_pkg, ori_noc_hub)
  end else begin : g_edge
    `ORI_TB_REGS_FABRIC(ori_edge_types_pkg, ori_noc_edge)
  end
  `undef ORI_TB_REGS_FABRIC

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
    exp = ori_tb_regs_pkg::ori_tb_cfg_expect(Hub, 1'b0);
    mgr = new("apb", u_apb);
    mgr.max_wait = 200;
    test = new(Hub ? "regs_chain_top_hub" : "regs_chain_top_edge", mgr, Hub ? 2 : 0, N, Hub, exp);
    for (int unsigned r = 0; r < N; r++) test.kind[r] = ori_tb_regs_pkg::ori_tb_router_kind(Hub, r);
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
