// tb: top-level bench of the edge-compute (CfgSel 0 XY, 1 YX: ori_noc_edge) or sensor-hub
// (CfgSel 2: ori_noc_hub) fabric. ori_top_harness holds the fabric with the bench's clocks,
// resets, interrupt lines and ports, instantiated once with the configuration's types. The
// probes of the coverage are bound into the design here: ori_top_noc_probe into ori_noc
// (ejection and injection links, NI events), ori_top_vc_occ_mon into every router VC buffer
// (fill level), ori_top_gate_probe into every clock gate and ori_top_rst_probe into every reset
// synchronizer. The test class named by +top_test runs in ori_top_env_pkg; a watchdog
// (+top_timeout_us, default 3000 us of simulated time) ends a hung run with TEST FAILED.
// +top_test=regs_chain_top_edge (CfgSel 0) or regs_chain_top_hub (CfgSel 2) runs the register
// bench's status-chain test of the whole fabric (ori_tb_regs_pkg::ori_tb_top_test) on this
// bench instead, so that it needs no simulator of its own: the fabric reached only over its
// APB4 port, the AXI ports idle, every domain reset together.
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
  // Status-chain test of the whole fabric (register bench, test plan "Registers and status
  // chain"). The AXI ports are held idle: no manager request, no subordinate response, as in
  // the register bench. Every domain is in reset for 200 ns from the start, then released
  // together. Ends the simulation.
  // ------------------------------------------------------------------------------------------
  task automatic run_regs_chain(input string name, input ori_top_cfg cfg);
    localparam int unsigned N = ori_pkg::num_routers(Cfg);
    ori_tb_regs_pkg::ori_tb_cfg_expect_t exp;
    ori_apb_agent_pkg::ori_apb_manager   mgr;
    ori_tb_regs_pkg::ori_tb_top_test     test;
    if (name != (IsHub ? "regs_chain_top_hub" : "regs_chain_top_edge") || CfgSel == 1) begin
      $error("test %s does not run on configuration %0d", name, CfgSel);
      $display("TEST FAILED");
      $finish;
      return;
    end
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      cfg.mi_vif[m].aw_valid = 1'b0;
      cfg.mi_vif[m].w_valid  = 1'b0;
      cfg.mi_vif[m].ar_valid = 1'b0;
      cfg.mi_vif[m].b_ready  = 1'b0;
      cfg.mi_vif[m].r_ready  = 1'b0;
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      cfg.si_vif[s].aw_ready = 1'b0;
      cfg.si_vif[s].w_ready  = 1'b0;
      cfg.si_vif[s].ar_ready = 1'b0;
      cfg.si_vif[s].b_valid  = 1'b0;
      cfg.si_vif[s].r_valid  = 1'b0;
    end
    #200ns;
    g_ctl_vif.rst_noc_n = 1'b1;
    g_ctl_vif.rst_cfg_n = 1'b1;
    g_ctl_vif.rst_ep_n  = '1;
    exp                 = ori_tb_regs_pkg::ori_tb_cfg_expect(IsHub, 1'b0);
    mgr                 = new("apb", g_apb_vif);
    mgr.max_wait        = 200;
    test                = new(name, mgr, int'(CfgSel), N, IsHub, exp);
    for (int unsigned r = 0; r < N; r++)
      test.kind[r] = ori_tb_regs_pkg::ori_tb_router_kind(IsHub, r);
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
    // $finish ends the simulation at the end of the time step, so the branches do not fall
    // through into each other.
    if (name.substr(0, 13) == "regs_chain_top") begin
      run_regs_chain(name, cfg);
    end else begin
      test = make_test(name, cfg);
      if (test == null) begin
        $error("unknown test %s", name);
        $display("TEST FAILED");
        $finish;
      end else begin
        $display("%0t test %s on configuration %0d", $time, name, CfgSel);
        test.run();
      end
    end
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
