// ori_top_scan_test: the scan controls (architecture, section 9; integration guide, "Scan"),
// with the probes the bench binds into every clock gate (ori_top_gate_probe) and every reset
// synchronizer (ori_top_rst_probe) of the fabric.
//   1. Functional mode, idle, gating on: the gates suppress edges (the probe can see it).
//   2. scan_mode_i high: idle and traffic; no gate suppresses an edge, every gate's test enable
//      is high at every edge, no router's GATED_CYCLES moves.
//   3. scan_mode_i high: every pin reset asserted and released between clock edges: at once,
//      with no clock edge in between, every reset synchronizer's output equals its pin, low
//      and then high. The same release in functional mode must leave every synchronizer low
//      (two edges of synchronization), which shows that the probe sees the difference.
//   4. After a functional reset and bring-up, scan_en_i alone high: no edge suppressed; then
//      traffic in functional mode, checked by the scoreboard.
class ori_top_scan_test extends ori_top_base_test;

  ori_top_hooks h;

  function new(ori_top_cfg cfg, string name = "top_scan");
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.txn_per_mi = 20;
  endfunction

  task traffic(int unsigned n);
    ori_top_traffic_vseq vseq;
    vseq            = new(env);
    vseq.txn_per_mi = n;
    vseq.run();
    drain(400000);
  endtask

  task gated_sum(output longint unsigned n);
    int unsigned g;
    n = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      h.cnt_gated(r, g);
      n += g;
    end
  endtask

  // All pin resets to level, between clock edges; then every reset probe compares.
  task pins(bit level, output int unsigned checked, output int unsigned mismatch);
    int unsigned c0;
    int unsigned m0;
    @(negedge env.ctl.clk_noc);
    #0.3ns;
    env.ctl.rst_noc_n = level;
    env.ctl.rst_cfg_n = level;
    env.ctl.rst_ep_n  = level ? '1 : '0;
    #0.1ns;
    c0 = ori_top_hook_probe_pkg::rst_checked;
    m0 = ori_top_hook_probe_pkg::rst_mismatch;
    ori_top_hook_probe_pkg::check_req++;
    #0.01ns;
    checked  = ori_top_hook_probe_pkg::rst_checked - c0;
    mismatch = ori_top_hook_probe_pkg::rst_mismatch - m0;
  endtask

  virtual task body();
    longint unsigned e0;
    longint unsigned e1;
    longint unsigned t0;
    longint unsigned g0;
    longint unsigned g1;
    int unsigned     n;
    int unsigned     bad;
    int unsigned     exp_sync;
    h        = new(env);
    exp_sync = 2 + 4 * cfg.num_ep;
    if (ori_top_hook_probe_pkg::rst_syncs != exp_sync) begin
      fail($sformatf(
           "%0d reset synchronizers in the fabric, expected %0d (2 + 4 per endpoint)",
           ori_top_hook_probe_pkg::rst_syncs,
           exp_sync
           ));
    end
    // 1. functional mode
    e0 = ori_top_hook_probe_pkg::gated_edges();
    repeat (1000) @(posedge env.ctl.clk_noc);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    if (e1 == e0) fail("functional mode, idle: no edge suppressed (gating not seen)");
    $display("SCAN functional idle: %0d edges suppressed by %0d gates", e1 - e0,
             ori_top_hook_probe_pkg::gates);
    // 2. scan mode
    env.ctl.scan_mode = 1'b1;
    repeat (10) @(posedge env.ctl.clk_noc);
    gated_sum(g0);
    e0 = ori_top_hook_probe_pkg::gated_edges();
    t0 = ori_top_hook_probe_pkg::test_en_low_edges;
    repeat (1000) @(posedge env.ctl.clk_noc);
    traffic(cfg.txn_per_mi);
    gated_sum(g1);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    if (e1 != e0) fail($sformatf("scan_mode_i high: %0d edges suppressed", e1 - e0));
    if (ori_top_hook_probe_pkg::test_en_low_edges != t0) begin
      fail($sformatf(
           "scan_mode_i high: %0d gate edges with the test enable low",
           ori_top_hook_probe_pkg::test_en_low_edges - t0
           ));
    end
    if (g1 != g0) fail($sformatf("scan_mode_i high: GATED_CYCLES grew by %0d", g1 - g0));
    // 3. reset synchronizers in scan mode
    pins(1'b0, n, bad);
    if (n != exp_sync || bad != 0)
      fail($sformatf(
           "scan mode, pin resets low: %0d synchronizers checked, %0d not low at once", n, bad));
    if (ori_top_hook_probe_pkg::rst_pin_low < exp_sync)
      fail("not every synchronizer saw its pin low");
    pins(1'b1, n, bad);
    if (n != exp_sync || bad != 0)
      fail($sformatf(
           "scan mode, pin resets released: %0d synchronizers checked, %0d not high at once", n, bad
           ));
    $display("SCAN reset synchronizers: %0d pass their pin reset in scan mode", n);
    env.ctl.scan_mode = 1'b0;
    pins(1'b0, n, bad);
    repeat (20) @(posedge env.ctl.clk_noc);
    pins(1'b1, n, bad);
    if (bad != exp_sync)
      fail($sformatf(
           "functional mode, pin resets released: %0d of %0d synchronizers followed at once",
           n - bad,
           n
           ));
    // 4. functional mode again: bring-up, scan_en_i alone, traffic
    for (int unsigned m = 0; m < cfg.num_mi; m++) env.mgr[m].clear();
    repeat (50) @(posedge env.ctl.clk_noc);
    env.apb.wait_reset();
    env.drv.forget_masks();
    env.bringup();
    env.ctl.scan_en = 1'b1;
    repeat (10) @(posedge env.ctl.clk_noc);
    e0 = ori_top_hook_probe_pkg::gated_edges();
    repeat (1000) @(posedge env.ctl.clk_noc);
    e1 = ori_top_hook_probe_pkg::gated_edges();
    if (e1 != e0) fail($sformatf("scan_en_i high: %0d edges suppressed", e1 - e0));
    env.ctl.scan_en = 1'b0;
    traffic(cfg.txn_per_mi);
    errors += h.errors;
  endtask

endclass
