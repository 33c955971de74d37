// ori_top_harness: the fabric under test with the bench's clocks, resets and ports, for one
// configuration's types (tb instantiates it once, with the edge or the hub types).
// Clocks: NoC 500 MHz, every endpoint 400 MHz, APB 100 MHz, each with a random phase from the
// simulation seed; the endpoint clocks share one phase unless +top_ep_phase=distinct. Resets and the interrupt lines go through ori_top_ctl_if, which the
// environment drives and watches. Every MI and SI port is one ori_top_port (agent interface,
// adapter, protocol checker); the APB port has the APB agent's interface. The interfaces are
// published to ori_top_env_pkg (g_mi_vif, g_si_vif, g_apb_vif, g_ctl_vif).
// DUT: ori_noc_hub (CfgSel 2) or ori_noc_edge (CfgSel 0 XY, 1 YX). Probes bound into the
// design (ori_top_noc_probe into ori_noc, ori_top_vc_occ_mon into every router VC buffer)
// feed the coverage collector.
// Quiesce and scan: qreq_i, qack_o, scan_mode_i and scan_en_i are connected to ctl.qreq,
// ctl.qack, ctl.scan_mode and ctl.scan_en (ctl drives qreq and the scan inputs low until a test
// sets them).
module ori_top_harness #(
    parameter int unsigned CfgSel    = 0,
    parameter type         axi_req_t = logic,
    parameter type         axi_rsp_t = logic,
    parameter type         apb_req_t = logic,
    parameter type         apb_rsp_t = logic
);

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam bit IsHub = (CfgSel == 2);
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned NumMi = ori_pkg::num_mi(Cfg);
  localparam int unsigned NumSi = ori_pkg::num_si(Cfg);

  // Endpoint index of the n-th MI (want_mi) or SI, in ascending router order.
  function automatic int unsigned ep_of(input bit want_mi, input int unsigned n);
    int unsigned e;
    int unsigned k;
    e = 0;
    k = 0;
    for (int unsigned r = 0; r < ori_pkg::num_routers(Cfg); r++) begin
      if (Cfg.ep[r] == ori_pkg::EpNone) continue;
      if ((want_mi && ori_pkg::is_mi(Cfg.ep[r])) || (!want_mi && ori_pkg::is_si(Cfg.ep[r]))) begin
        if (k == n) return e;
        k++;
      end
      e++;
    end
    return 0;
  endfunction

  function automatic bit lite_of(input bit want_mi, input int unsigned n);
    int unsigned k;
    k = 0;
    for (int unsigned r = 0; r < ori_pkg::num_routers(Cfg); r++) begin
      if ((want_mi && ori_pkg::is_mi(Cfg.ep[r])) || (!want_mi && ori_pkg::is_si(Cfg.ep[r]))) begin
        if (k == n)
          return (Cfg.ep[r] == ori_pkg::EpMiAxiLite) || (Cfg.ep[r] == ori_pkg::EpSiAxiLite);
        k++;
      end
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Clocks, resets, interrupts
  // ------------------------------------------------------------------------------------------
  logic             clk_noc;
  logic             clk_cfg;
  logic [NumEp-1:0] clk_ep;
  logic [NumEp-1:0] rst_ep_n;
  logic             irq_error;
  logic             irq_timeout;

  initial begin
    clk_noc = 1'b0;
    #($urandom_range(1999) * 0.001);
    forever #1 clk_noc = ~clk_noc;
  end

  initial begin
    clk_cfg = 1'b0;
    #($urandom_range(9999) * 0.001);
    forever #5 clk_cfg = ~clk_cfg;
  end

  // Endpoint clocks. +top_ep_phase=distinct: each endpoint clock has its own random phase, for
  // the tests whose subject is the clock crossings (test plan, "Top level"). Default
  // (+top_ep_phase=shared): all endpoint clocks have the phase drawn for endpoint 0, still
  // asynchronous to clk_noc and clk_cfg, and change in one time step; this costs far less
  // simulation (top_hub on one build: 31.3 CPU-s with distinct phases, 13.4 with one shared
  // phase). Each endpoint draws its phase in both modes, so the random sequence of the rest of
  // the bench is the same in both.
  for (genvar e = 0; e < NumEp; e++) begin : g_clk_ep
    initial begin
      int unsigned phase_ps;
      string       mode;
      phase_ps = $urandom_range(2499);
      mode     = "shared";
      void'($value$plusargs("top_ep_phase=%s", mode));
      if (mode == "distinct") begin
        clk_ep[e] = 1'b0;
        #(phase_ps * 0.001);
        forever #1.25 clk_ep[e] = ~clk_ep[e];
      end else if (e == 0) begin
        if (mode != "shared") begin
          $error("+top_ep_phase=%s: expected shared or distinct", mode);
          $display("TEST FAILED");
          $finish;
        end
        clk_ep = '0;
        #(phase_ps * 0.001);
        forever #1.25 clk_ep = ~clk_ep;
      end
    end
  end

  ori_top_ctl_if ctl (
      .clk_noc(clk_noc),
      .clk_cfg(clk_cfg)
  );

  assign rst_ep_n = ctl.rst_ep_n[NumEp-1:0];
  logic [NumEp-1:0] qack;
  assign ctl.qack[NumEp-1:0] = qack;
  assign ctl.irq_error       = irq_error;
  assign ctl.irq_timeout     = irq_timeout;

  initial ori_top_env_pkg::g_ctl_vif = ctl;

  // ------------------------------------------------------------------------------------------
  // Ports
  // ------------------------------------------------------------------------------------------
  axi_req_t [NumMi-1:0] mi_req;
  axi_rsp_t [NumMi-1:0] mi_rsp;
  axi_req_t [NumSi-1:0] si_req;
  axi_rsp_t [NumSi-1:0] si_rsp;
  apb_req_t             apb_req;
  apb_rsp_t             apb_rsp;

  ori_apb_if apb_if (
      .clk_i (clk_cfg),
      .rst_ni(ctl.rst_cfg_n)
  );

  initial ori_top_env_pkg::g_apb_vif = apb_if;

  ori_apb_if_adapter #(
      .AddrW    (32),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_adapter (
      .bus      (apb_if),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  for (genvar m = 0; m < NumMi; m++) begin : g_mi
    localparam int unsigned Ep = ep_of(1'b1, m);
    axi_rsp_t unused_rsp;
    ori_top_port #(
        .IsMi     (1'b1),
        .Lite     (lite_of(1'b1, m)),
        .Idx      (m),
        .AddrW    (Cfg.axi_addr_w),
        .DataW    (Cfg.axi_data_w),
        .IdW      (Cfg.axi_id_w),
        .UserW    (Cfg.axi_user_w),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_port (
        .clk_i (clk_ep[Ep]),
        .rst_ni(rst_ep_n[Ep]),
        .req_o (mi_req[m]),
        .rsp_i (mi_rsp[m]),
        .req_i ('0),
        .rsp_o (unused_rsp)
    );
  end

  for (genvar s = 0; s < NumSi; s++) begin : g_si
    localparam int unsigned Ep = ep_of(1'b0, s);
    axi_req_t unused_req;
    ori_top_port #(
        .IsMi     (1'b0),
        .Lite     (lite_of(1'b0, s)),
        .Idx      (s),
        .AddrW    (Cfg.axi_addr_w),
        .DataW    (Cfg.axi_data_w),
        .IdW      (Cfg.axi_id_w),
        .UserW    (Cfg.axi_user_w),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_port (
        .clk_i (clk_ep[Ep]),
        .rst_ni(rst_ep_n[Ep]),
        .req_o (unused_req),
        .rsp_i ('0),
        .req_i (si_req[s]),
        .rsp_o (si_rsp[s])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Fabric under test
  // ------------------------------------------------------------------------------------------
  if (IsHub) begin : g_dut
    ori_noc_hub u_dut (
        .clk_noc_i    (clk_noc),
        .rst_noc_ni   (ctl.rst_noc_n),
        .clk_cfg_i    (clk_cfg),
        .rst_cfg_ni   (ctl.rst_cfg_n),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .clk_ep_i     (clk_ep),
        .rst_ep_ni    (rst_ep_n),
        .mi_req_i     (mi_req),
        .mi_rsp_o     (mi_rsp),
        .si_req_o     (si_req),
        .si_rsp_i     (si_rsp),
        .irq_error_o  (irq_error),
        .irq_timeout_o(irq_timeout),
        .qreq_i       (ctl.qreq[NumEp-1:0]),
        .qack_o       (qack),
        .scan_mode_i  (ctl.scan_mode),
        .scan_en_i    (ctl.scan_en)
    );
  end else begin : g_dut
    ori_noc_edge #(
        .RouteYx(CfgSel == 1)
    ) u_dut (
        .clk_noc_i    (clk_noc),
        .rst_noc_ni   (ctl.rst_noc_n),
        .clk_cfg_i    (clk_cfg),
        .rst_cfg_ni   (ctl.rst_cfg_n),
        .apb_req_i    (apb_req),
        .apb_rsp_o    (apb_rsp),
        .clk_ep_i     (clk_ep),
        .rst_ep_ni    (rst_ep_n),
        .mi_req_i     (mi_req),
        .mi_rsp_o     (mi_rsp),
        .si_req_o     (si_req),
        .si_rsp_i     (si_rsp),
        .irq_error_o  (irq_error),
        .irq_timeout_o(irq_timeout),
        .qreq_i       (ctl.qreq[NumEp-1:0]),
        .qack_o       (qack),
        .scan_mode_i  (ctl.scan_mode),
        .scan_en_i    (ctl.scan_en)
    );
  end

endmodule
