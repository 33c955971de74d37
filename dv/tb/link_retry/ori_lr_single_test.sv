// ori_lr_single_test (+test=single): every single-bit error of the header codeword and of the
// payload codeword (data and check bits), each on the wire of a flit sent for the first time,
// under random traffic on all VCs. Link document, "Receiver": a single-bit error is never a
// reason for a replay; the flit is accepted and corrected downstream. Expected: no link event,
// no retry, every hit flit accepted and corrected (the scoreboard's corrected count equals
// the injections), and every cycle as the reference model predicts.
class ori_lr_single_test extends ori_lr_test;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   n;
    env.src.auto_pct = 30;
    env.snk.set_hold(0, 2);
    mark();
    n = 0;
    for (int unsigned b = 0; b < env.c.hdr_cw_w; b++) begin
      r = new(LrWireHdr, LrFlitNew, bit_mask(b));
      inject(r);
      env.wait_cycles(6);
      n++;
    end
    for (int unsigned b = 0; b < env.c.pl_cw_w; b++) begin
      r = new(LrWirePl, LrFlitNew, bit_mask(b));
      inject(r);
      env.wait_cycles(6);
      n++;
    end
    env.drain(5000, {name, " single-bit errors"});
    expect_delta("retries", env.d_retry - m_retry, 0);
    for (int k = 1; k < 7; k++)
      expect_delta($sformatf("link events of kind %0d", k), rx_delta(k) + tx_delta(k), 0);
    expect_delta("flits corrected downstream", env.sb.corrected - m_corr, n);
    $display("RESULT link_single_errors_%0d %0d injected, %0d retries", env.cfg_idx, n,
             env.d_retry - m_retry);
  endtask

endclass
