// ori_router_gating_test: the router's clock gate (router specification, "Clock gating")
// against its definition in every cycle (ori_router_wire_log: gated_o from clkgate_en_i, the
// scan inputs, the router's activity and the 4-cycle hold, and the probe on the gate's output
// clock), with the performance events checked in every cycle as well.
//   1. gating off: one 3-flit packet per present input and VC into the idle router; latency
//      from the scoreboard; no cycle gated;
//   2. gating on: the same packets, each sent only once the gate is closed: the latency must
//      equal that of phase 1 (2 cycles: the wake-up costs no cycle), the gate closes exactly
//      4 cycles after the last activity;
//   3. bursts of random traffic with random backpressure separated by idle gaps, gating on:
//      scoreboard clean, gated cycles counted;
//   4. scan: scan_mode_i, then scan_en_i, high with gating enabled: no cycle gated, every
//      edge of the gated clock present, zero-load latency unchanged; CTRL.clkgate_en cleared
//      while the gate is closed opens it at the next edge.
class ori_router_gating_test extends ori_router_perf_test;
  localparam int unsigned Hold = 4;  // GateHoldCycles of the router specification

  int              zl_dst     [ori_pkg::NumPorts];
  longint unsigned lat_off    [ori_pkg::NumPorts] [NumVc];
  longint unsigned lat_on_max;

  function new(ori_router_env environment, string test_name);
    super.new(environment, test_name);
    lat_on_max = 0;
  endfunction

  virtual function void check_more(longint unsigned c0, longint unsigned c1, string where);
    log.check_gate(c0, c1, Hold, where);
  endfunction

  task wait_gated(string where);
    int waited;
    waited = 0;
    while (env.ctl.gated !== 1'b1 && waited < 40) begin
      @(posedge env.ctl.clk_i);
      waited++;
    end
    if (env.ctl.gated !== 1'b1)
      fail($sformatf("%s: gate not closed after %0d idle cycles", where, waited));
  endtask

  // One 3-flit packet per present input and VC; with closed set, each waits for a closed gate.
  task zero_load(bit on, string where);
    longint unsigned c0;
    longint unsigned lat;
    no_backpressure();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!env.port_en[p] || zl_dst[p] < 0) continue;
      for (int v = 0; v < NumVc; v++) begin
        if (on) wait_gated($sformatf("%s input %0d VC %0d", where, p, v));
        c0 = log.now() + 1;
        @(posedge env.ctl.clk_i);
        env.sb.clear_stats();
        push_packet(p, v, 3, zl_dst[p]);
        finish_phase(c0, $sformatf("%s input %0d VC %0d", where, p, v));
        lat = env.sb.max_lat;
        if (env.sb.out_flits != 3 || env.sb.min_lat != lat) begin
          fail($sformatf(
               "%s input %0d VC %0d: %0d flits, latency %0d..%0d",
               where,
               p,
               v,
               env.sb.out_flits,
               env.sb.min_lat,
               lat
               ));
        end
        if (!on) lat_off[p][v] = lat;
        else if (lat > lat_on_max) lat_on_max = lat;
        if (on && lat != lat_off[p][v]) begin
          fail($sformatf(
               "input %0d VC %0d: latency %0d cycles with gating on, %0d with it off",
               p,
               v,
               lat,
               lat_off[p][v]
               ));
        end
        if (lat != 2)
          fail($sformatf("%s input %0d VC %0d: latency %0d, the pipeline gives 2", where, p, v, lat
               ));
      end
    end
  endtask

  task idle_window(int unsigned n, string where);
    longint unsigned c0;
    c0 = log.now() + 1;
    env.wait_cycles(n + 1);
    log.check_gate(c0, log.now() - 1, Hold, where);
  endtask

  task run();
    longint unsigned c0;
    longint unsigned g;
    longint unsigned total;
    clear_expect();
    log.start();
    for (int p = 0; p < ori_pkg::NumPorts; p++) zl_dst[p] = env.port_en[p] ? routable_dst(p) : -1;
    env.ctl.clkgate_en <= 1'b0;
    env.wait_cycles(4);
    c0 = log.now() + 1;
    zero_load(1'b0, "gating off");
    g = log.gated_cycles(c0, log.now() - 1);
    if (g != 0) fail($sformatf("gating off: %0d gated cycles", g));

    c0 = log.now() + 1;
    env.ctl.clkgate_en <= 1'b1;
    idle_window(20, "gate enabled while idle");
    zero_load(1'b1, "gating on");
    total = log.gated_cycles(c0, log.now() - 1);
    $display("RESULT router_zero_load_latency_gated_%s %0d cycles target <= 2", name, lat_on_max);

    c0 = log.now() + 1;
    for (int burst = 0; burst < 4; burst++) begin
      for (int p = 0; p < ori_pkg::NumPorts; p++) begin
        env.rcv[p].set_delay(0, $urandom_range(6));
        env.drv[p].idle_pct = $urandom_range(60);
      end
      random_traffic(12, $sformatf("gated burst %0d", burst));
      idle_window($urandom_range(30, 5), $sformatf("idle after burst %0d", burst));
    end
    g = log.gated_cycles(c0, log.now() - 1);
    total += g;
    if (g == 0) fail("random bursts with idle gaps: no gated cycle");
    $display("%s: %0d gated cycles in the random bursts", name, g);

    // Scan: test enable forces the gate on.
    no_backpressure();
    wait_gated("before scan");
    c0 = log.now() + 1;
    env.ctl.scan_mode <= 1'b1;
    idle_window(30, "scan_mode_i high, idle");
    zero_load(1'b0, "scan_mode_i high");
    env.ctl.scan_mode <= 1'b0;
    env.ctl.scan_en   <= 1'b1;
    idle_window(30, "scan_en_i high, idle");
    zero_load(1'b0, "scan_en_i high");
    g = log.gated_cycles(c0, log.now() - 1);
    if (g != 0) fail($sformatf("scan inputs high: %0d gated cycles", g));
    env.ctl.scan_en <= 1'b0;
    idle_window(20, "scan inputs released");
    wait_gated("after scan");
    env.ctl.clkgate_en <= 1'b0;
    idle_window(10, "gating disabled while the gate is closed");
    env.ctl.clkgate_en <= 1'b1;
    idle_window(10, "gating enabled again");
    total += log.gated_cycles(c0, log.now() - 1);
    $display("RESULT router_gated_cycles_%s %0d", name, total);
    errors += log.errors;
    $display("%s: clock gate and performance events checked in every cycle, %0d mismatches", name,
             log.errors);
  endtask

endclass
