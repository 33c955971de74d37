// ori_mi_random_test: constrained-random traffic through the MI. Reads and writes of every
// length, type, size and strobe pattern from many IDs (more than there are tags) to every
// mapped region, mixed with unmapped (DECERR), illegal (SLVERR) and WLAST-mismatch bursts;
// W beats may precede their AW; random valid and ready on every AXI and flit channel; the
// emulator answers out of order across tags with random latency, error responses, poisoned R
// beats, RRESP changes and truncated R packets. Poisoned B flits are not sent here: the MI
// discards them and the timeout answers (ori_mi_timeout_test), and a drop mark left by that
// timeout may take a later response of the same tag, which this test does not predict.
// Plusargs: +mi_n=<transactions> (default 3000), +mi_pressure=<percent> (default 70).
class ori_mi_random_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned pressure;
    int unsigned pick;
    int          kind;
    if (!$value$plusargs("mi_n=%d", n)) n = 3000;
    if (!$value$plusargs("mi_pressure=%d", pressure)) pressure = 70;
    reset();
    env.set_pressure(pressure);
    env.mgr.w_before_aw     = 1'b1;
    env.mgr.max_outstanding = 24;
    env.mgr.id_max          = env.lite ? 0 : 31;
    env.emu.lat_min         = 0;
    env.emu.lat_max         = 40;
    env.emu.err_resp_pct    = 10;
    env.emu.poison_b_pct    = 0;
    env.emu.poison_r_pct    = 5;
    env.emu.resp_change_pct = 10;
    env.emu.trunc_pct       = 5;
    for (int unsigned i = 0; i < n; i++) begin
      pick = $urandom_range(99);
      kind = (pick < 76) ? 0 : (pick < 86) ? 1 : (pick < 94) ? 2 : 3;
      if (env.lite && kind >= 2) kind = 0;
      env.mgr.send(make($urandom_range(1), kind));
      // Keep the queue short so that the mix reaches the MI interleaved.
      while (env.mgr.wr_pend.size() + env.mgr.rd_pend.size() > 8) @(posedge ctl.clk_i);
    end
    drain("random traffic");
    final_checks();
    $display("random: %0d checked, %0d network, %0d DECERR, %0d local SLVERR", env.sb.n_checked,
             env.sb.n_net, env.sb.n_decerr, env.sb.n_slverr);
    $display("random: %0d WLAST mismatches, at most %0d in flight", env.sb.n_wlast_bad,
             env.sb.max_in_flight);
    if (env.sb.n_decerr == 0 || (!env.lite && (env.sb.n_slverr == 0 || env.sb.n_wlast_bad == 0)))
    begin
      fail("the mix did not reach every outcome");
    end
  endtask

endclass
