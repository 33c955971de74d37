// ori_lr_burst_test (+test=burst): error bursts. Link document, "Receiver" (a control error
// under drop issues no new NACK; the next current word shows the loss), "Lost NACK",
// "Cumulative credits", "Link failure" (bcnt counts bad backward words in a row).
//   Forward: bursts of 2 to 12 consecutive words (flits and idle words alike) with the same
//   two-bit control flip, then bursts of 2 to 6 consecutive flits with an uncorrectable
//   header, and of 2 to 6 with an uncorrectable payload.
//   Backward: bursts of 1 to 7 consecutive bad words (below the limit of 8: no failure).
//   Both directions at once: 10 bursts of random flips (forward 1 to 3 control bits or 1 to 2
//   header or payload bits, backward 1 to 3 bits) on 4 to 7 consecutive cycles (a backward
//   burst of 8 would reach the failure limit; the fail test covers that).
// Expected: the model's per-cycle prediction, every flit delivered once and in order, no
// LinkErrFail, credits conserved.
class ori_lr_burst_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   len;
    env.src.auto_pct = 50;
    env.snk.set_hold(0, 2);
    mark();
    for (int unsigned n = 2; n <= 12; n++) begin
      r = new(LrWireCtrl, LrAny, two_bits($urandom_range(5), 6 + $urandom_range(5)), n);
      inject(r);
      env.wait_cycles(20);
    end
    for (int unsigned n = 2; n <= 6; n++) begin
      r = new(LrWireHdr, LrFlit, two_bits(0, 1 + $urandom_range(env.c.hdr_cw_w - 2)), n);
      inject(r);
      env.wait_cycles(20);
      r = new(LrWirePl, LrFlit, two_bits(0, 1 + $urandom_range(env.c.pl_cw_w - 2)), n);
      inject(r);
      env.wait_cycles(20);
    end
    for (int unsigned n = 1; n <= 7; n++) begin
      r = new(LrWireBwd, LrAny, bit_mask($urandom_range(env.bwd_w - 1)), n);
      inject(r);
      env.wait_cycles(20);
    end
    for (int i = 0; i < 10; i++) begin
      len             = $urandom_range(7, 4);
      env.inj.fwd_pct = 100;
      env.inj.bwd_pct = 100;
      env.wait_cycles(len);
      env.inj.fwd_pct = 0;
      env.inj.bwd_pct = 0;
      env.wait_cycles(30);
    end
    expect_delta("LinkErrFail", tx_delta(ori_pkg::LinkErrFail), 0);
    $display("RESULT link_bursts_%0d %0d retries, %0d replayed flits", env.cfg_idx,
             env.d_retry - m_retry, env.d_replay - m_replay);
  endtask

endclass
