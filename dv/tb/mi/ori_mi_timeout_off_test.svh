// ori_mi_timeout_off_test: TIMEOUT_LIMIT 0 under errors (AXI network interface specification,
// "Timeout": 0 leaves no state behind on any path). With the limit at 0:
//   a lost B and a lost R, each followed by a same-ID transaction: answered SLVERR by loss
//     detection (lost_rsp), never by a timeout;
//   a poisoned B followed by a same-ID write: discarded (discard), then answered by loss
//     detection;
//   a response of another epoch (stale) followed by a same-ID transaction: dropped
//     (late_drop), the transaction answered by loss detection, the next one normally;
// then the MI must be idle (idle_o) with nothing left. The limit is then set to 40 ticks of 4
// cycles and 200 random transactions with responses within 60 cycles must complete without a
// timeout or late_drop event: no timer or mark left from the errors.
class ori_mi_timeout_off_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  // A faulty transaction (kind 0 lost, 1 poisoned B, 2 stale epoch) and a same-ID one behind.
  task pair(bit is_write, int kind, int id);
    ori_axi_item a;
    ori_axi_item b;
    int unsigned s [5];
    snapshot(s);
    env.reset_counts();
    env.emu.hold = 1'b1;
    a            = burst(is_write, id, region_addr(1, 64'h100), 3);
    if (kind == 0) begin
      send_plan(a, -1, 4);
    end else begin
      send_plan(a, 2, 4);
      if (kind == 1) env.sb.plan_poison_b[int'(a.serial)] = 1'b1;
      else env.sb.plan_epoch_skew[int'(a.serial)] = 1;
    end
    b = burst(is_write, id, region_addr(1, 64'h200), 3);
    send_plan(b, 2, 0);
    wait_requests(2, "timeout off");
    env.emu.hold = 1'b0;
    wait_done(a, "timeout off, faulty");
    wait_done(b, "timeout off, behind");
    cycles(20);
    expect_events($sformatf("limit 0, %s kind %0d", is_write ? "write" : "read", kind), s, 0,
                  (kind == 2) ? 1 : 0, 1, (kind == 1) ? 1 : 0);
  endtask

  virtual task run();
    int unsigned n;
    reset();
    ctl.timeout_limit = '0;
    env.set_pressure(100);
    env.emu.lat_min = 0;
    env.emu.lat_max = 4;
    pair(1'b1, 0, 1);
    pair(1'b0, 0, 2);
    pair(1'b1, 1, 3);
    pair(1'b1, 2, 4);
    pair(1'b0, 2, 5);
    drain("timeout off");
    cycles(20);
    if (ctl.idle !== 1'b1) fail("limit 0: the MI is not idle after the errors were resolved");
    // Timeout on: nothing left behind may fire.
    ctl.prescale      = 3;
    ctl.timeout_limit = ori_pkg::TimeoutW'(40);
    env.sb.to_period  = 4;
    env.sb.to_limit   = 40;
    n                 = ctl.n_timeout + ctl.n_late_drop;
    env.set_pressure(80);
    env.emu.lat_max = 60;
    for (int i = 0; i < 200; i++) begin
      env.mgr.send(make($urandom_range(1), 0));
      while (env.mgr.wr_pend.size() + env.mgr.rd_pend.size() > 6) @(posedge ctl.clk_i);
    end
    drain("after the limit is set");
    if (ctl.n_timeout + ctl.n_late_drop != n) begin
      fail($sformatf(
           "%0d timeout or late_drop events after the limit was set",
           ctl.n_timeout + ctl.n_late_drop - n
           ));
    end
    final_checks();
  endtask

endclass
