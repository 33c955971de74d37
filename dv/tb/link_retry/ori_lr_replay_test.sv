// ori_lr_replay_test (+test=replay): errors during a replay and back-to-back NACKs. Link
// document, "Receiver", "Sender" (a NACK during a replay restarts it from its seq; the flit
// in the link register still goes out with the old generation and is dropped), "Lost NACK"
// (the replayed expected flit itself lost: the next current word is out of sequence).
//   1. For k = 0, 1, 2: an uncorrectable payload on a new flit, then on the k-th flit of the
//      replay: two LinkErrPl, two retries.
//   2. An uncorrectable payload, then a control error on the first replayed flit: LinkErrPl,
//      LinkErrCtrl (no NACK under drop), then LinkErrSeq on the next flit, two retries.
//   3. Back-to-back NACKs: an uncorrectable payload, then the expected (first current) flit
//      of each of the next three replays hit (uncorrectable header): four NACKs in a row.
// Full-rate traffic keeps every replay at least three flits long.
class ori_lr_replay_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  task first_error();
    ori_lr_inj_req r;
    r = new(LrWirePl, LrFlitNew, two_bits(2, 9));
    inject(r);
  endtask

  virtual task body();
    ori_lr_inj_req r;
    env.src.auto_pct = 100;
    env.snk.set_hold(0, 0);
    env.wait_cycles(20);
    for (int k = 0; k < 3; k++) begin
      mark();
      first_error();
      r = new(LrWirePl, LrFlitReplay, two_bits(0, 5), 1, k);
      inject(r);
      env.wait_cycles(20);
      expect_delta($sformatf("replay error %0d: LinkErrPl", k), rx_delta(ori_pkg::LinkErrPl), 2);
      expect_delta($sformatf("replay error %0d: retries", k), env.d_retry - m_retry, 2);
    end
    mark();
    first_error();
    r = new(LrWireCtrl, LrFlitReplay, bit_mask(4));
    inject(r);
    env.wait_cycles(20);
    expect_delta("lost replayed flit: LinkErrCtrl", rx_delta(ori_pkg::LinkErrCtrl), 1);
    expect_delta("lost replayed flit: LinkErrSeq", rx_delta(ori_pkg::LinkErrSeq), 1);
    expect_delta("lost replayed flit: retries", env.d_retry - m_retry, 2);
    mark();
    first_error();
    r = new(LrWireHdr, LrReplayExp, two_bits(1, 3), 3);
    inject(r);
    env.wait_cycles(30);
    expect_delta("back-to-back NACKs: LinkErrHdr", rx_delta(ori_pkg::LinkErrHdr), 3);
    expect_delta("back-to-back NACKs: retries", env.d_retry - m_retry, 4);
    $display("RESULT link_replay_errors_%0d %0d retries, %0d replayed flits", env.cfg_idx,
             env.d_retry, env.d_replay);
  endtask

endclass
