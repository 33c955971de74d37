// tb: top-level bench of the edge-compute (CfgSel 0 XY, 1 YX: ori_noc_edge) or sensor-hub
// (CfgSel 2: ori_noc_hub) fabric. ori_top_harness holds the fabric with the bench's clocks,
// resets, interrupt lines and ports, instantiated once with the configuration's types. The
// probes of the coverage are bound into the design here: ori_top_noc_probe into ori_noc
// (ejection and injection links, NI events), ori_top_vc_occ_mon into every router VC buffer
// (fill level), ori_top_gate_probe into every clock gate and ori_top_rst_probe into every reset
// synchronizer. The test class named by +top_test runs in ori_top_env_pkg; a watchdog
// (+top_timeout_us, default 3000 us of simulated time) ends a hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgSel = 0
);

  import ori_top_env_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam bit IsHub = (CfgSel == 2);

  if (IsHub) begin : g_hub
    ori_top_harness #(
        .CfgSel   (CfgSel),
        .axi_req_t(ori_hub_types_pkg::axi_req_t),
        .axi_rsp_t(ori_hub_types_pkg::axi_rsp_t),
        .apb_req_t(ori_hub_types_pkg::apb_req_t),
        .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
    ) u_harness ();
  end else begin : g_edge
    ori_top_harness #(
        .CfgSel   (CfgSel),
        .axi_req_t(ori_edge_types_pkg::axi_req_t),
        .axi_rsp_t(ori_edge_types_pkg::axi_rsp_t),
        .apb_req_t(ori_edge_types_pkg::apb_req_t),
        .apb_rsp_t(ori_edge_types_pkg::apb_rsp_t)
    ) u_harness ();
  end

  bind ori_noc ori_top_noc_probe #(
      .Cfg       (Cfg),
      .link_fwd_t(link_fwd_t)
  ) u_top_probe (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_n),
      .ep_ej_fwd_i (ep_ej_fwd),
      .ep_inj_fwd_i(ep_inj_fwd),
      .ni_evt_i    (ni_evt)
  );

  // Probes of the clock-gating and scan tests: every clock gate and reset synchronizer.
  bind ori_tech_clkgate ori_top_gate_probe u_top_gate_probe (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

  bind ori_rst_sync ori_top_rst_probe u_top_rst_probe (
      .rst_ni     (rst_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (rst_no)
  );

  bind ori_router_vc_buf ori_top_vc_occ_mon #(
      .Depth(Depth)
  ) u_top_occ (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .level_i(8'(level_q))
  );

  // ------------------------------------------------------------------------------------------
  // Direct way of the driver's DPI bridge: its register accesses would call these exported
  // tasks, which Verilator requires to complete in zero time, so an APB agent cannot serve
  // them. This bench uses the stepped way only (ori_top_drv); a call here fails.
  // ------------------------------------------------------------------------------------------
  export "DPI-C" task ori_tb_apb_read;
  export "DPI-C" task ori_tb_apb_write;

  task automatic ori_tb_apb_read(input int addr, output int data);
    $error(
        "driver used the direct register access (read 0x%03h); this bench serves the stepped one",
        addr);
    data = 0;
  endtask

  task automatic ori_tb_apb_write(input int addr, input int data);
    $error("driver used the direct register access (write 0x%03h = 0x%08h); %s", addr, data,
           "this bench serves the stepped one");
  endtask

  // ------------------------------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------------------------------
  initial begin
    ori_top_cfg       cfg;
    ori_top_base_test test;
    string            name;
    #0.001;
    g_ctl_vif.rst_noc_n = 1'b0;
    g_ctl_vif.rst_cfg_n = 1'b0;
    g_ctl_vif.rst_ep_n  = '0;
    cfg                 = new(Cfg, int'(CfgSel));
    for (int m = 0; m < int'(cfg.num_mi); m++) cfg.mi_vif[m] = g_mi_vif[m];
    for (int s = 0; s < int'(cfg.num_si); s++) cfg.si_vif[s] = g_si_vif[s];
    cfg.apb_vif = g_apb_vif;
    cfg.ctl_vif = g_ctl_vif;
    if (!$value$plusargs("top_test=%s", name)) name = IsHub ? "top_hub" : "top_random_edge";
    test = make_test(name, cfg);
    if (test == null) begin
      $error("unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    $display("%0t test %s on configuration %0d", $time, name, CfgSel);
    test.run();
  end

  initial begin
    longint unsigned timeout_us;
    timeout_us = 3000;
    void'($value$plusargs("top_timeout_us=%d", timeout_us));
    #(timeout_us * 1000.0);
    $error("watchdog: %0d us of simulated time without an end of test", timeout_us);
    $display("TEST FAILED");
    $finish;
  end

endmodule
