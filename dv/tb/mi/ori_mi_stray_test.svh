// ori_mi_stray_test: stray heads on VC1 and VC2 toward the MI (AXI network interface
// specification, "Manager interface": VC1 and VC2 carry nothing toward an MI, each head is
// drained and pulses discard; "Events": two sources of one kind in a cycle are held in a
// pending count that saturates at PendMax = 15, so only more than 15 cycles in a row with two
// or more sources lose events). The emulator presents a single-flit packet on both VC1 and
// VC2 in every cycle of a burst, with the MI otherwise idle: n cycles give 2 * n events, of
// which max(0, n - 15) are lost, so min(2 * n, n + 15) discard pulses. Bursts of 8, 15 (the
// longest without a loss), 16 and 40 cycles, each counted after the pending count has emptied;
// then traffic under background stray heads completes and passes the scoreboard (the discard
// count is not checked there: response discards may share a cycle with the stray heads).
class ori_mi_stray_test extends ori_mi_base_test;

  localparam int unsigned PendMax = 15;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  task burst_of(int unsigned n);
    int unsigned s   [5];
    int unsigned exp;
    snapshot(s);
    env.emu.stray_cycles = n;
    // The burst, then the pending count empties at one pulse per cycle.
    cycles(n + PendMax + 20);
    exp = (n > PendMax) ? n + PendMax : 2 * n;
    expect_events($sformatf("stray burst of %0d cycles", n), s, 0, 0, 0, exp, 0);
    $display("stray burst of %0d cycles: %0d discard events, expected %0d", n,
             ctl.n_discard - s[3], exp);
  endtask

  virtual task run();
    reset();
    env.set_pressure(100);
    burst_of(8);
    burst_of(15);
    burst_of(16);
    burst_of(40);
    // Traffic with stray heads beside it.
    for (int i = 0; i < 100; i++) env.mgr.send(make($urandom_range(1), ($urandom_range(9) == 0)));
    for (int i = 0; i < 10; i++) begin
      cycles($urandom_range(200, 50));
      env.emu.stray_cycles = $urandom_range(30, 1);
    end
    drain("traffic with stray heads");
    final_checks();
  endtask

endclass
