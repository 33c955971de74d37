// ori_lr_fail_test (+test=fail): link failure. Link document, "Link failure": bcnt (bad
// backward words in a row) or rcnt (replays without progress) reaching LinkRetryLimit (8)
// reports LinkErrFail once, in the cycle of the word that makes it so, and perf_o.failed
// from the next cycle until reset; traffic goes on unchanged.
//   1. Eight bad backward words in a row: one LinkErrFail; failed set; eight more: no second
//      LinkErrFail; every flit still delivered.
//   2. Reset: failed clears.
//   3. The sender's flit injection (flit_flip_i, two payload bits) on every flit entering
//      the link register, replays included, for 80 flits: replays without progress reach the
//      limit, one LinkErrFail; then the link recovers and delivers every flit in order.
// The failure cycle and the event's fields come from the reference model (per-cycle check).
class ori_lr_fail_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    env.src.auto_pct = 40;
    env.snk.set_hold(0, 2);
    env.wait_cycles(20);
    mark();
    r = new(LrWireBwd, LrAny, bit_mask(env.bwd_w - 1), 8);
    inject(r);
    env.wait_cycles(4);
    expect_delta("8 bad backward words: LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 1);
    if (env.vif.tx_perf.failed !== 1'b1) fail("perf_o.failed not set after LinkErrFail");
    r = new(LrWireBwd, LrAny, bit_mask(0), 8);
    inject(r);
    env.wait_cycles(20);
    expect_delta("16 bad backward words: LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 1);
    env.drain(5000, {name, " backward failure"});
    env.reset_dut(3);
    env.wait_cycles(2);
    if (env.vif.tx_perf.failed !== 1'b0) fail("perf_o.failed not cleared by reset");
    mark();
    env.src.auto_pct = 100;
    r                = new(LrFlipPl, LrAny, two_bits(4, 7), 80);
    inject(r, 4000);
    env.wait_cycles(20);
    expect_delta("replays without progress: LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 1);
    if (env.d_retry - m_retry < 8) fail($sformatf("only %0d retries", env.d_retry - m_retry));
    if (env.vif.tx_perf.failed !== 1'b1) fail("perf_o.failed not set by the replay limit");
    $display("RESULT link_fail_%0d %0d retries before and after the failure", env.cfg_idx,
             env.d_retry - m_retry);
  endtask

endclass
