// ori_top_gating_test: router and NI clock gating at the top level (architecture, section 9;
// router specification, "Clock gating"; integration guide, "Clock gating"), read through the C
// driver over DPI, with the gate probes of the bench (ori_top_gate_probe in every
// ori_tech_clkgate).
//   1. CTRL reads its reset value (clkgate_en and err_report_en set): gating is on.
//   2. Random traffic from every MI with random backpressure, gating on: the scoreboard checks
//      every transaction; the gates suppress edges while the traffic runs.
//   3. Idle: every router's GATED_CYCLES grows (an idle router's clock is off), and so do the
//      probes' suppressed edges.
//   4. CTRL.clkgate_en cleared: idle and traffic again; no router's GATED_CYCLES moves and no
//      gate suppresses an edge; set again: gating resumes, traffic checked again.
class ori_top_gating_test extends ori_top_base_test;

  ori_top_hooks h;

  function new(ori_top_cfg cfg, string name = "top_gating");
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.txn_per_mi = 40;
  endfunction

  task gated_all(output int unsigned g[$]);
    int unsigned n;
    g.delete();
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      h.cnt_gated(r, n);
      g.push_back(n);
    end
  endtask

  task traffic(int unsigned n);
    ori_top_traffic_vseq vseq;
    vseq            = new(env);
    vseq.txn_per_mi = n;
    vseq.run();
    drain(400000);
  endtask

  virtual task body();
    int unsigned     ctrl;
    int unsigned     g0    [$];
    int unsigned     g1    [$];
    longint unsigned e0;
    longint unsigned e1;
    longint unsigned total;
    h = new(env);
    h.ctrl_get(ctrl);
    if (ctrl != 3)
      fail($sformatf("CTRL reads 0x%0h after reset, the register map gives 0x3", ctrl));
    if (ori_top_hook_probe_pkg::gates != cfg.num_routers + cfg.num_ep) begin
      fail($sformatf(
           "%0d clock gates in the fabric, one per router and NI gives %0d",
           ori_top_hook_probe_pkg::gates,
           cfg.num_routers + cfg.num_ep
           ));
    end
    e0 = ori_top_hook_probe_pkg::gated_edges();
    traffic(cfg.txn_per_mi);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    $display("GATING random traffic: %0d edges suppressed by %0d gates", e1 - e0,
             ori_top_hook_probe_pkg::gates);
    if (e1 == e0) fail("no clock edge suppressed during the random traffic");

    gated_all(g0);
    e0 = ori_top_hook_probe_pkg::gated_edges();
    repeat (3000) @(posedge env.ctl.clk_noc);
    gated_all(g1);
    e1    = ori_top_hook_probe_pkg::gated_edges();
    total = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      total += g1[r] - g0[r];
      if (g1[r] - g0[r] < 2000) begin
        fail($sformatf("router %0d: GATED_CYCLES grew by %0d in 3000 idle cycles", r, g1[r] - g0[r]
             ));
      end
    end
    $display("GATING idle: GATED_CYCLES grew by %0d over %0d routers; %0d edges suppressed", total,
             cfg.num_routers, e1 - e0);
    $display("RESULT top_gated_cycles_idle %0d router cycles in 3000 idle cycles", total);
    if (e1 - e0 < 2000 * (cfg.num_routers + cfg.num_ep))
      fail($sformatf("only %0d edges suppressed in 3000 idle cycles", e1 - e0));

    h.ctrl_set(2);
    gated_all(g0);
    e0 = ori_top_hook_probe_pkg::gated_edges();
    repeat (1000) @(posedge env.ctl.clk_noc);
    traffic(10);
    gated_all(g1);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      if (g1[r] != g0[r])
        fail($sformatf("router %0d: %0d gated cycles with CTRL.clkgate_en clear", r, g1[r] - g0[r]
             ));
    end
    if (e1 != e0) fail($sformatf("%0d edges suppressed with CTRL.clkgate_en clear", e1 - e0));

    h.ctrl_set(3);
    e0 = ori_top_hook_probe_pkg::gated_edges();
    traffic(cfg.txn_per_mi);
    repeat (500) @(posedge env.ctl.clk_noc);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    if (e1 == e0) fail("gating did not resume after CTRL.clkgate_en was set again");
    errors += h.errors;
  endtask

endclass
