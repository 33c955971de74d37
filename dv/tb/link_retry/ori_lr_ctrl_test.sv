// ori_lr_ctrl_test (+test=ctrl): every single-bit error of the link's control words. Link
// document, "Link words", "Receiver", "Sender", "Lost NACK, without a timeout".
//   Forward control codeword (valid, seq, gen, check bits): each bit flipped on a word that
//   carries a flit (sent the first time) and on an idle word: LinkErrCtrl (rcv_seq 0), a
//   NACK and a retry for each (on an idle word a replay of what is unacknowledged, possibly
//   nothing).
//   Backward codeword (cumulative credits, ACK sequence, NACK, gen, check bits): each bit
//   flipped on an ACK word, and on a NACK word (made by an uncorrectable payload first):
//   LinkErrBwd for each, the word ignored; the next good word restores credits and
//   acknowledgement and a lost NACK is served by the next NACK word, so one retry per NACK.
// Expected, besides the model's per-cycle prediction: the event counts above, no failure,
// every flit delivered once and in order, credits conserved (drain).
class ori_lr_ctrl_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   nf;
    int unsigned   nb;
    env.src.auto_pct = 15;
    env.snk.set_hold(0, 3);
    // Forward control codeword
    mark();
    nf = 0;
    for (int unsigned b = 0; b < env.fwd_w; b++) begin
      r = new(LrWireCtrl, LrFlitNew, bit_mask(b));
      inject(r);
      env.wait_cycles(12);
      r = new(LrWireCtrl, LrIdle, bit_mask(b));
      inject(r);
      env.wait_cycles(12);
      nf += 2;
    end
    env.drain(5000, {name, " forward control bits"});
    expect_delta("LinkErrCtrl", rx_delta(ori_pkg::LinkErrCtrl), nf);
    expect_delta("other receiver events", rx_delta(2) + rx_delta(3) + rx_delta(4), 0);
    expect_delta("retries", env.d_retry - m_retry, nf);
    $display("RESULT link_ctrl_fwd_errors_%0d %0d injected, %0d LinkErrCtrl, %0d retries",
             env.cfg_idx, nf, rx_delta(ori_pkg::LinkErrCtrl), env.d_retry - m_retry);
    // Backward codeword
    mark();
    nb = 0;
    for (int unsigned b = 0; b < env.bwd_w; b++) begin
      r = new(LrWireBwd, LrAck, bit_mask(b));
      inject(r);
      env.wait_cycles(8);
      r = new(LrWirePl, LrFlitNew, two_bits(0, 1 + b % (env.c.pl_cw_w - 1)));
      inject(r);
      r = new(LrWireBwd, LrNack, bit_mask(b));
      inject(r);
      env.wait_cycles(12);
      nb += 2;
    end
    env.drain(5000, {name, " backward bits"});
    expect_delta("LinkErrBwd", tx_delta(ori_pkg::LinkErrBwd), nb);
    expect_delta("LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 0);
    expect_delta("LinkErrPl", rx_delta(ori_pkg::LinkErrPl), nb / 2);
    expect_delta("retries", env.d_retry - m_retry, nb / 2);
    $display("RESULT link_ctrl_bwd_errors_%0d %0d injected, %0d LinkErrBwd, %0d retries",
             env.cfg_idx, nb, tx_delta(ori_pkg::LinkErrBwd), env.d_retry - m_retry);
  endtask

endclass
