// ori_lr_double_test (+test=double): every double-bit error of the header codeword and of the
// payload codeword (every pair of bit positions), each on the wire of a flit sent for the
// first time, spaced so that each is its own NACK. Link document, "Receiver": an in-sequence
// flit with an uncorrectable header (LinkErrHdr) or payload (LinkErrPl) is not accepted and
// NACKed; "Sender": the replay resends it. Expected: one LinkErrHdr per header pair, one
// LinkErrPl per payload pair, one retry per injection, no other link event, every flit
// delivered once and in order, every cycle as the reference model predicts.
class ori_lr_double_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   nh;
    int unsigned   np;
    env.src.auto_pct = 40;
    env.snk.set_hold(0, 1);
    mark();
    nh = 0;
    np = 0;
    for (int unsigned a = 0; a < env.c.hdr_cw_w; a++) begin
      for (int unsigned b = a + 1; b < env.c.hdr_cw_w; b++) begin
        r = new(LrWireHdr, LrFlitNew, two_bits(a, b));
        inject(r);
        env.wait_cycles(10);
        nh++;
      end
    end
    for (int unsigned a = 0; a < env.c.pl_cw_w; a++) begin
      for (int unsigned b = a + 1; b < env.c.pl_cw_w; b++) begin
        r = new(LrWirePl, LrFlitNew, two_bits(a, b));
        inject(r);
        env.wait_cycles(10);
        np++;
      end
    end
    env.drain(5000, {name, " double-bit errors"});
    expect_delta("LinkErrHdr", rx_delta(ori_pkg::LinkErrHdr), nh);
    expect_delta("LinkErrPl", rx_delta(ori_pkg::LinkErrPl), np);
    expect_delta("LinkErrCtrl + LinkErrSeq", rx_delta(1) + rx_delta(2), 0);
    expect_delta("sender events", tx_delta(5) + tx_delta(6), 0);
    expect_delta("retries", env.d_retry - m_retry, nh + np);
    $display("RESULT link_double_errors_%0d %0d header and %0d payload pairs, %0d retries",
             env.cfg_idx, nh, np, env.d_retry - m_retry);
  endtask

endclass
