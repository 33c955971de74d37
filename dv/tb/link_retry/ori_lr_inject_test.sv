// ori_lr_inject_test (+test=inject): the pair's own injection inputs. Link document,
// "Sender" (flit_flip_i flips the flit entering the link register; link_inj_i.fwd_mask the
// forward control codeword of the next word carrying a flit; both fire in the cycle the word
// enters; the replay buffer holds the flit as offered, so a replay sends it clean) and
// "Receiver" (link_inj_i.bwd_mask flips the backward register input, fire in that cycle).
//   1. flit_flip_i, each header codeword bit once: corrected downstream, no retry.
//   2. flit_flip_i, two payload bits, 20 times: LinkErrPl and a replay that is accepted clean.
//   3. link_inj_i.fwd, each forward control bit once: LinkErrCtrl and a retry each.
//   4. link_inj_i.bwd, each backward bit once: LinkErrBwd each, no failure.
// Fire outputs are checked in every cycle against the model.
class ori_lr_inject_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    env.src.auto_pct = 30;
    env.snk.set_hold(0, 2);
    mark();
    for (int unsigned b = 0; b < env.c.hdr_cw_w; b++) begin
      r = new(LrFlipHdr, LrAny, bit_mask(b));
      inject(r);
      env.wait_cycles(8);
    end
    env.drain(3000, {name, " flit_flip_i header bits"});
    expect_delta("flit_flip_i single bits: retries", env.d_retry - m_retry, 0);
    expect_delta("flit_flip_i single bits: corrected", env.sb.corrected - m_corr, env.c.hdr_cw_w);
    mark();
    for (int i = 0; i < 20; i++) begin
      r = new(LrFlipPl, LrAny, two_bits(i, i + 1 + $urandom_range(20)));
      inject(r);
      env.wait_cycles(12);
    end
    env.drain(3000, {name, " flit_flip_i payload pairs"});
    expect_delta("flit_flip_i double bits: LinkErrPl", rx_delta(ori_pkg::LinkErrPl), 20);
    expect_delta("flit_flip_i double bits: retries", env.d_retry - m_retry, 20);
    mark();
    for (int unsigned b = 0; b < env.fwd_w; b++) begin
      r = new(LrInjFwd, LrAny, bit_mask(b));
      inject(r);
      env.wait_cycles(12);
    end
    env.drain(3000, {name, " link_inj_i forward bits"});
    expect_delta("link_inj_i fwd: LinkErrCtrl", rx_delta(ori_pkg::LinkErrCtrl), env.fwd_w);
    expect_delta("link_inj_i fwd: retries", env.d_retry - m_retry, env.fwd_w);
    mark();
    for (int unsigned b = 0; b < env.bwd_w; b++) begin
      r = new(LrInjBwd, LrAny, bit_mask(b));
      inject(r);
      env.wait_cycles(8);
    end
    env.drain(3000, {name, " link_inj_i backward bits"});
    expect_delta("link_inj_i bwd: LinkErrBwd", tx_delta(ori_pkg::LinkErrBwd), env.bwd_w);
    expect_delta("link_inj_i bwd: LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 0);
    $display("RESULT link_inject_inputs_%0d %0d retries", env.cfg_idx, env.d_retry);
  endtask

endclass
