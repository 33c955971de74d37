// ori_mi_wlast_test: B never before the last W handshake at the MI (AXI network interface
// specification, "Write path"), with WLAST early, late (missing at beat len + 1, 1 to 4 extra
// beats) and in place, and W beats slow (WVALID 3 % of the cycles) so that the B from a
// zero-latency emulator reaches the MI while the extra beats are still coming. A watcher on
// the AXI port records the cycle of each write's last W handshake (writes go one ID, in send
// order); each BVALID handshake must come after it. A WLAST mismatch answers SLVERR (the
// scoreboard) with a protocol-error event. Then the timeout (10 ticks of 4 cycles) with a lost
// B and a late WLAST: the timeout answer comes no earlier than (limit - 1) tick periods after
// the last W handshake.
class ori_mi_wlast_test extends ori_mi_base_test;

  ori_axi_item w_order[$];
  int unsigned t_wlast[int];
  int unsigned w_count;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  task watch();
    forever begin
      @(posedge ctl.clk_i);
      if (!ctl.rst_n) continue;
      if (env.axi_vif.w_valid && env.axi_vif.w_ready && w_order.size() > 0) begin
        w_count++;
        if (w_count == w_order[0].w_beats) begin
          t_wlast[int'(w_order[0].serial)] = env.axi_vif.cycle;
          void'(w_order.pop_front());
          w_count = 0;
        end
      end
    end
  endtask

  function ori_axi_item wr(int len, int w_beats, int off);
    ori_axi_item it;
    it         = burst(1'b1, 7, region_addr(2, 64'h100 * 64'(off)), len);
    it.w_beats = w_beats;
    w_order.push_back(it);
    return it;
  endfunction

  function void check_order(ori_axi_item it);
    if (!t_wlast.exists(int'(it.serial))) begin
      fail($sformatf("%s: no last W handshake seen", it.sprint()));
    end else if (it.t_first <= t_wlast[int'(it.serial)]) begin
      fail($sformatf(
           "%s: B in cycle %0d, last W handshake in cycle %0d",
           it.sprint(),
           it.t_first,
           t_wlast[int'(it.serial)]
           ));
    end
  endfunction

  virtual task run();
    ori_axi_item its[$];
    ori_axi_item it;
    int unsigned d;
    reset();
    w_count = 0;
    fork
      watch();
    join_none
    env.set_pressure(100);
    env.emu.lat_min     = 0;
    env.emu.lat_max     = 0;
    env.mgr.w_valid_pct = 3;
    for (int i = 0; i < 24; i++) begin
      int len;
      int wb;
      len = 1 + (i % 4) * 4;
      case (i % 3)
        0:       wb = len + 1 + 1 + (i % 4);  // late: 1 to 4 extra beats
        1:       wb = (i % 4) + 1;  // early
        default: wb = len + 1;
      endcase
      it = wr(len, wb, i);
      env.mgr.send(it);
      its.push_back(it);
    end
    foreach (its[i]) wait_done(its[i], "wlast", 30000);
    foreach (its[i]) check_order(its[i]);
    env.mgr.w_valid_pct = 100;
    // Timeout with a late WLAST: the timer starts when the extra beats are taken.
    ctl.prescale        = 3;
    ctl.timeout_limit   = ori_pkg::TimeoutW'(10);
    env.mgr.w_valid_pct = 2;
    it                  = wr(3, 8, 40);
    send_plan(it, -1, 3);
    wait_done(it, "wlast timeout", 30000);
    check_order(it);
    if (it.done && t_wlast.exists(int'(it.serial))) begin
      d = it.t_first - t_wlast[int'(it.serial)];
      $display("wlast: timeout answer %0d cycles after the last W handshake", d);
      if (d < 9 * 4) fail($sformatf("timeout answer %0d cycles after the last W handshake", d));
    end
    env.mgr.w_valid_pct = 100;
    ctl.prescale        = 63;
    ctl.timeout_limit   = ori_pkg::TimeoutW'(1000);
    drain("wlast");
    final_checks();
  endtask

endclass
