// ori_lr_nack_test (+test=nack): lost NACKs. Link document, "Lost NACK, without a timeout": a
// NACK is a level in every backward word while the receiver drops; a corrupted NACK word is
// ignored (LinkErrBwd) and the next good one starts the replay; the generation bit makes the
// repeated NACK words harmless. For n = 1 .. 7 (below the failure limit of 8 bad words in a
// row), each with a random single bit of the backward codeword and then with the nack bit
// itself: an uncorrectable payload, then the next n NACK words hit. Expected per trial: one
// LinkErrPl, n LinkErrBwd, exactly one retry; no failure; every flit once and in order.
class ori_lr_nack_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   nack_bit;
    int unsigned   b;
    env.src.auto_pct = 60;
    env.snk.set_hold(0, 2);
    nack_bit = NumVc * env.cred_w + 3;
    for (int unsigned n = 1; n <= 7; n++) begin
      for (int kind = 0; kind < 2; kind++) begin
        mark();
        b = (kind == 0) ? $urandom_range(env.bwd_w - 1) : nack_bit;
        r = new(LrWirePl, LrFlitNew, two_bits(3, 11));
        inject(r);
        r = new(LrWireBwd, LrNack, bit_mask(b), n);
        inject(r);
        env.wait_cycles(24);
        expect_delta($sformatf("%0d lost NACK words (bit %0d): LinkErrBwd", n, b), tx_delta(
                     ori_pkg::LinkErrBwd), n);
        expect_delta($sformatf("%0d lost NACK words: retries", n), env.d_retry - m_retry, 1);
        expect_delta($sformatf("%0d lost NACK words: LinkErrPl", n), rx_delta(ori_pkg::LinkErrPl),
                     1);
        expect_delta("LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 0);
      end
    end
    $display("RESULT link_lost_nack_%0d %0d retries, %0d LinkErrBwd", env.cfg_idx, env.d_retry,
             env.d_tx_evt[ori_pkg::LinkErrBwd]);
  endtask

endclass
