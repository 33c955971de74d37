// ori_mi_timeout_test: the MI's timeout and late responses (AXI network interface
// specification, "Timeout", "Outstanding table and tags"), with a tick every Period
// cycles and a limit of Limit ticks. The scoreboard checks every answer (a timeout: SLVERR,
// len + 1 R beats with RLAST, in the window after the request packet); here the event counts
// and the order are checked per scenario:
//   lost: a read and a write whose response never comes: answered SLVERR, one timeout event,
//     no late_drop;
//   late: the response comes after the timeout (a read split into several R packets by RRESP
//     changes, a write): dropped, late_drop counted; the next same-ID transaction gets its own
//     response, so every packet of the late burst was dropped;
//   poisoned B: discarded (discard event), the write answered SLVERR by the timeout;
//   order: a lost read behind a same-ID 16-beat read whose beats the manager takes slowly: its
//     SLVERR beats follow the last beat of the earlier read, and a later same-ID DECERR read
//     follows them;
//   reuse: a transaction times out, a transaction sent at once takes its slot with the next
//     epoch; the late response (old epoch) comes while the new one is outstanding (same ID) or
//     after it has completed (another ID and destination): it is dropped (one late_drop) and
//     the new one gets its own response, never the late one and never a timeout;
//   same cycle: the response of a read (then of a write) is sent at offsets -8 .. +4 cycles
//     around the cycle of the timeout event measured for a lost transaction on the same tick
//     phase; each is answered exactly once, either with the response or SLVERR with one
//     late_drop, both outcomes occur, and the following same-ID transaction gets its own
//     response.
// The scoreboard checks every slot's epoch against the model (advanced after a timeout).
class ori_mi_timeout_test extends ori_mi_base_test;

  localparam int unsigned Period = 4;
  localparam int unsigned Limit = 10;
  localparam int SweepLo = -8;
  localparam int SweepHi = 4;

  bit [63:0] dest_a;
  bit [63:0] dest_b;
  int        cal_r;
  int        cal_w;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  // Waits for the tick phase counter to reach 0 (the next request then issues on a fixed
  // phase of the timebase).
  task align();
    @(posedge ctl.clk_i);
    while (ctl.tick_phase != 0) @(posedge ctl.clk_i);
  endtask

  // Long enough for a drop mark that no response uses to retire (a second limit) with margin.
  task settle();
    cycles(4 * Limit * Period + 50);
  endtask

  task expect_counts(string what, int unsigned t0, int unsigned d0, int unsigned x0,
                     int unsigned exp_t, int unsigned exp_d, int unsigned exp_x);
    if (ctl.n_timeout - t0 != exp_t || ctl.n_late_drop - d0 != exp_d ||
        ctl.n_discard - x0 != exp_x) begin
      fail($sformatf(
           "%s: events timeout %0d late_drop %0d discard %0d, expected %0d %0d %0d",
           what,
           ctl.n_timeout - t0,
           ctl.n_late_drop - d0,
           ctl.n_discard - x0,
           exp_t,
           exp_d,
           exp_x
           ));
    end
  endtask

  virtual task run();
    reset();
    ctl.prescale      = Period - 1;
    ctl.timeout_limit = ori_pkg::TimeoutW'(Limit);
    env.sb.to_period  = Period;
    env.sb.to_limit   = Limit;
    env.set_pressure(100);
    env.emu.lat_min      = 0;
    env.emu.lat_max      = 4;
    env.emu.err_resp_pct = 0;
    dest_a               = ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 0, 0) + 64'h400;
    dest_b               = ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 1, 0) + 64'h400;
    lost();
    late();
    poisoned_b();
    order();
    reuse();
    same_cycle(1'b0);
    same_cycle(1'b1);
    drain("timeout test");
    if (ctl.n_timeout != env.sb.n_timed_out) begin
      fail($sformatf(
           "%0d timeout events, %0d transactions answered by the timeout",
           ctl.n_timeout,
           env.sb.n_timed_out
           ));
    end
    $display("timeout test: %0d transactions answered by the timeout", env.sb.n_timed_out);
    final_checks();
  endtask

  task lost();
    ori_axi_item it;
    int unsigned t0;
    int unsigned d0;
    int unsigned x0;
    for (int dir = 0; dir < 2; dir++) begin
      t0 = ctl.n_timeout;
      d0 = ctl.n_late_drop;
      x0 = ctl.n_discard;
      it = burst(dir == 0, 1, dest_a, dir == 0 ? 3 : 7);
      align();
      send_plan(it, -1, 1);
      wait_done(it, "lost");
      expect_counts(dir == 0 ? "lost write" : "lost read", t0, d0, x0, 1, 0, 0);
      // Cycle of the timeout event after the request packet, on this tick phase.
      if (dir == 0) cal_w = int'(ctl.last_timeout_cycle) - int'(env.sb.t_req_of[int'(it.serial)]);
      else cal_r = int'(ctl.last_timeout_cycle) - int'(env.sb.t_req_of[int'(it.serial)]);
      settle();
    end
    $display("timeout: event %0d cycles after the request packet (write), %0d (read)", cal_w,
             cal_r);
  endtask

  task late();
    ori_axi_item it;
    ori_axi_item nx;
    int unsigned t0;
    int unsigned d0;
    int unsigned x0;
    int unsigned ndrop;
    for (int dir = 0; dir < 2; dir++) begin
      t0                      = ctl.n_timeout;
      d0                      = ctl.n_late_drop;
      x0                      = ctl.n_discard;
      // A read split into R packets by RRESP changes.
      env.emu.resp_change_pct = 100;
      it                      = burst(dir == 0, 2, dest_a, 11);
      send_plan(it, int'(Limit * Period) + 30, 1);
      wait_done(it, "late");
      env.emu.resp_change_pct = 0;
      nx                      = burst(dir == 0, 2, dest_a, 5);
      env.mgr.send(nx);
      wait_done(nx, "after a late response");
      ndrop = ctl.n_late_drop - d0;
      $display("late response (%0d = write): %0d late_drop events", 1 - dir, ndrop);
      if (ctl.n_timeout - t0 != 1 || ndrop == 0 || ctl.n_discard != x0) begin
        fail($sformatf(
             "late %s: events timeout %0d late_drop %0d discard %0d, expected 1, >= 1, 0",
             dir == 0 ? "write" : "read",
             ctl.n_timeout - t0,
             ndrop,
             ctl.n_discard - x0
             ));
      end
      settle();
    end
  endtask

  task poisoned_b();
    ori_axi_item it;
    ori_axi_item nx;
    int unsigned t0;
    int unsigned d0;
    int unsigned x0;
    t0 = ctl.n_timeout;
    d0 = ctl.n_late_drop;
    x0 = ctl.n_discard;
    it = burst(1'b1, 3, dest_a, 2);
    send_plan(it, 2, 1);
    env.sb.plan_poison_b[int'(it.serial)] = 1'b1;
    wait_done(it, "poisoned B");
    expect_counts("poisoned B", t0, d0, x0, 1, 0, 1);
    settle();
    nx = burst(1'b1, 3, dest_a, 2);
    env.mgr.send(nx);
    wait_done(nx, "after a poisoned B");
    settle();
  endtask

  task order();
    ori_axi_item a;
    ori_axi_item b;
    ori_axi_item c;
    env.mgr.r_ready_pct = 8;
    a                   = burst(1'b0, 7, dest_a, 15);
    b                   = burst(1'b0, 7, dest_a, 3);
    c                   = burst(1'b0, 7, 64'hF000_0000, 2);
    send_plan(a, 2, 0);
    send_plan(b, -1, 3);
    env.mgr.send(c);
    wait_done(c, "order", 20000);
    env.mgr.r_ready_pct = 100;
    if (!(a.done && b.done && c.done)) return;
    $display("order: 16-beat read done %0d, timed-out read beats %0d..%0d, DECERR read %0d..%0d",
             a.t_done, b.t_first, b.t_done, c.t_first, c.t_done);
    if (!(a.t_done < b.t_first && b.t_done < c.t_first)) begin
      fail("order: the same-ID answers did not come in request order");
    end
    if (int'(a.t_done) < int'(env.sb.t_req_of[int'(b.serial)] + Limit * Period)) begin
      fail("order: the earlier read was not still delivering beats when the timeout expired");
    end
    settle();
  endtask

  // A late response of an old epoch while the slot's new transaction runs (same ID: it comes
  // before the new one's response), or after the new one has completed (another ID to
  // another destination).
  task reuse();
    ori_axi_item a;
    ori_axi_item b;
    int unsigned t0;
    int unsigned d0;
    int unsigned x0;
    for (int v = 0; v < 4; v++) begin
      bit is_write;
      bit other_id;
      is_write = v[0];
      other_id = v[1];
      t0       = ctl.n_timeout;
      d0       = ctl.n_late_drop;
      x0       = ctl.n_discard;
      a        = burst(is_write, 10, dest_a, 3);
      // The late response comes 20 cycles after the timeout (same ID: before the new one's
      // own timeout), or 200 cycles after it (another ID: after the new one completed).
      send_plan(a, int'(Limit * Period) + (other_id ? 200 : 20), 1);
      wait_done(a, "reuse: timed out");
      b = burst(is_write, other_id ? 11 : 10, other_id ? dest_b : dest_a, 3);
      send_plan(b, other_id ? 2 : 10, 0);
      wait_done(b, "reuse: new transaction");
      cycles(300);
      if (env.sb.is_timeout_answer(b)) fail("reuse: the new transaction was not answered");
      $display("reuse (%s, %s ID): timed out on slot %0d epoch %0d, then slot %0d epoch %0d",
               is_write ? "write" : " read", other_id ? "another" : "the same",
               env.sb.slot_of[int'(a.serial)], env.sb.epoch_of[int'(a.serial)],
               env.sb.slot_of[int'(b.serial)], env.sb.epoch_of[int'(b.serial)]);
      expect_counts($sformatf("reuse %0d", v), t0, d0, x0, 1, 1, 0);
      settle();
    end
  endtask

  // The response sent around the cycle of the timeout event.
  task same_cycle(bit is_write);
    ori_axi_item it;
    ori_axi_item nx;
    int unsigned t0;
    int unsigned d0;
    int unsigned x0;
    int          cal;
    int unsigned n_rsp;
    int unsigned n_to;
    string       dir;
    string       outcome;
    dir   = is_write ? "write" : "read";
    cal   = is_write ? cal_w : cal_r;
    n_rsp = 0;
    n_to  = 0;
    for (int k = SweepLo; k <= SweepHi; k++) begin
      t0 = ctl.n_timeout;
      d0 = ctl.n_late_drop;
      x0 = ctl.n_discard;
      it = burst(is_write, 12, dest_a, is_write ? 3 : 7);
      align();
      // The emulator presents the response flit one cycle after its due cycle.
      send_plan(it, (cal + k - 1 > 0) ? cal + k - 1 : 0, 2);
      wait_done(it, "same cycle");
      cycles(Limit * Period);
      if (env.sb.is_timeout_answer(it)) begin
        n_to++;
        expect_counts($sformatf("same cycle %s %0d (timed out)", dir, k), t0, d0, x0, 1, 1, 0);
      end else begin
        n_rsp++;
        expect_counts($sformatf("same cycle %s %0d (answered)", dir, k), t0, d0, x0, 0, 0, 0);
      end
      if (env.sb.is_timeout_answer(it)) outcome = "timed out, response dropped";
      else outcome = "answered with the response";
      $display("same cycle %s: response offered %0d cycles after the timeout event: %s", dir, k,
               outcome);
      nx = burst(is_write, 12, dest_a, is_write ? 3 : 7);
      env.mgr.send(nx);
      wait_done(nx, "after the same-cycle case");
      if (env.sb.is_timeout_answer(nx)) begin
        fail($sformatf("same cycle %s %0d: the next same-ID transaction lost its response", dir, k
             ));
      end
      settle();
    end
    $display("same cycle %s: %0d answered with the response, %0d by the timeout", dir, n_rsp, n_to);
    if (n_rsp == 0 || n_to == 0) begin
      fail($sformatf("same cycle %s: the sweep did not cross the timeout", dir));
    end
  endtask

endclass
