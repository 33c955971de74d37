// ori_top_link_stuck_test: a stuck link (top_link_stuck_edge; link document, "Link failure";
// reliability specification, "Link-layer log"). The link is named by its sender
// (+top_stuck_router, default 5, +top_stuck_port, default 2 East); its receiver is the
// model's neighbour. From the model's routes every (MI, SI) pair whose request, write data or
// response packets cross the link is left out of the traffic, and the other pairs run random
// traffic (+top_txn per manager, default 60). With the error interrupt disabled the test arms
// a backward-word injection with the every bit at the receiver (one random bit of the backward
// codeword), so that every backward word the sender sees is bad. Expected, from the model's
// link pair (ori_top_link_pred::stuck): LinkErrFail after LinkRetryLimit bad words in a row;
// the test polls the sender's LINK_STATUS through the driver (ori_noc_link_status) until
// failed is set, then checks LINK_FAILED (ori_noc_link_failed: the sender's log port), the
// link log read without a clear (ori_noc_link_log_read: kind LinkErrBwd, the sender's log port,
// expected sequence number = the sender's oldest unacknowledged number, received number = the
// word's sequence field; both 0 on a link that has carried no flit, the received one with the
// mask's bits of the sequence field applied), at least LinkRetryLimit - 1 backward-word events
// counted and the port's failed bit (ori_noc_link_port_counts), ERR_STATUS.link of the node and
// its ERR_GROUP bit. It then
// disarms the injection and enables the error interrupt: the driver's service must read the
// node's link log (record with LINK_STATUS.failed) and clear it; LINK_FAILED stays set (a level
// until reset). The traffic of the other pairs must complete without error or timeout while
// the link is failed. Last, transactions of the pairs that cross the link run: a failed link
// whose backward path recovered keeps carrying traffic, and they must complete as well.
class ori_top_link_stuck_test extends ori_top_base_test;

  localparam int LinkRetryLimit = 8;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.txn_per_mi = 60;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  // The pair (m, s) has a packet on (router, port): request and write data from the MI, the
  // response from the SI.
  function bit pair_crosses(int unsigned m, int unsigned s, int unsigned router, int unsigned port);
    return env.esb.path_uses(cfg.mi_router[m], cfg.si_router[s], router, port) ||
        env.esb.path_uses(cfg.si_router[s], cfg.mi_router[m], router, port);
  endfunction

  task automatic poll_failed(int unsigned router, int unsigned max_polls, output int status);
    for (int unsigned n = 0; n < max_polls; n++) begin
      env.drv.link_status(router, status);
      if ((status & 8) != 0) return;
      repeat (20) @(posedge env.ctl.clk_noc);
    end
  endtask

  virtual task body();
    ori_top_traffic_vseq        vseq;
    ori_top_traffic_vseq        vseq2;
    int unsigned                tx_r;
    int unsigned                tx_p;
    int unsigned                rx_r;
    int unsigned                rx_p;
    int unsigned                n_left;
    int unsigned                n_run;
    bit                  [31:0] mask;
    int                         v;
    int                         st;
    int                         cap;
    int                         group;
    int unsigned                seq_lo;
    int unsigned                exp_rcv;
    int unsigned                t0;
    ori_top_err_rec             lrec;
    tx_r = 5;
    tx_p = 2;
    void'($value$plusargs("top_stuck_router=%d", tx_r));
    void'($value$plusargs("top_stuck_port=%d", tx_p));
    if (!cfg.link_retry) begin
      fail("the fabric has no link layer (CFG_EP.link_retry 0)");
      return;
    end
    if (tx_r >= cfg.num_routers || tx_p > 5 || !env.esb.link_present(tx_r, tx_p)) begin
      fail($sformatf("no link at router %0d port %0d", tx_r, tx_p));
      return;
    end
    env.esb.link_rx(tx_r, tx_p, rx_r, rx_p);
    // Traffic: the pairs that do not cross the link.
    vseq   = new(env);
    vseq2  = new(env);
    n_left = 0;
    n_run  = 0;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      vseq2.mi_active[m] = 1'b0;
      for (int unsigned s = 0; s < cfg.num_si; s++) begin
        vseq.pair_allowed[m][s]  = !pair_crosses(m, s, tx_r, tx_p);
        vseq2.pair_allowed[m][s] = !vseq.pair_allowed[m][s];
        if (vseq2.pair_allowed[m][s]) begin
          n_left++;
          vseq2.mi_active[m] = 1'b1;
        end else begin
          n_run++;
        end
      end
    end
    vseq.decerr_pct  = 0;
    vseq.slverr_pct  = 0;
    vseq2.decerr_pct = 0;
    vseq2.slverr_pct = 0;
    vseq2.txn_per_mi = 10;
    $display(
        "%0t STUCK link router %0d port %0d -> router %0d port %0d: %0d pairs cross it, %0d %s",
        $time, tx_r, tx_p, rx_r, rx_p, n_left, n_run, "run during the failure");
    if (n_left == 0 || n_run == 0) fail("the link is crossed by no pair or by every pair");
    // The model: the backward word bad in every cycle.
    mask = env.esb.rand_bit(cfg.link_bwd_cw_w);
    env.esb.pred.stuck(mask, 200);
    $display("%0t STUCK model: mask 0x%0h, LinkErrFail %0d cycles after the arming, %s", $time,
             mask, env.esb.pred.fail_cycle, env.esb.pred.sprint());
    if (env.esb.pred.fail_cycle < 0) fail("the model predicts no failure");
    // Sequence field of the backward codeword: bits [3 * cred_w + 2 : 3 * cred_w].
    seq_lo  = 3 * cfg.link_cred_w;
    exp_rcv = (mask >> seq_lo) & 7;
    env.drv.timeout_setup(1024, 7);
    env.progress_limit = 20000;
    env.drv.irq_enable(1'b0, 1'b1);
    fork
      vseq.run();
      begin
        repeat (2000) @(posedge env.ctl.clk_noc);
        env.drv.link_inj_arm(rx_r, rx_p, 0, 0, 2, mask);
        t0 = env.ctl.cycle;
        poll_failed(tx_r, 200, st);
        $display("%0t STUCK LINK_STATUS router %0d reads 0x%0h after %0d cycles", $time, tx_r, st,
                 env.ctl.cycle - t0);
        if ((st & 8) == 0) fail($sformatf("link not reported failed: LINK_STATUS 0x%0h", st));
        if ((st & 1) == 0) fail($sformatf("nothing captured: LINK_STATUS 0x%0h", st));
        env.drv.link_failed(tx_r, v);
        if (v != (1 << tx_p)) fail($sformatf("LINK_FAILED reads 0x%0h", v));
        env.drv.link_log_read(tx_r, OriDrvLogNoClear, lrec, env.ctl.cycle);
        $display("%0t STUCK link log read (no clear): %s", $time, lrec.sprint());
        if (lrec.link_kind != 5 || lrec.link_port != tx_p || lrec.link_exp_seq != 0 ||
            lrec.link_rcv_seq != exp_rcv || lrec.link_failed != (1 << tx_p)) begin
          fail($sformatf(
               "link log %s, expected kind 5 (backward word) port %0d exp 0 rcv %0d",
               lrec.sprint(),
               tx_p,
               exp_rcv
               ));
        end
        begin
          int c[8];
          env.drv.link_port_counts(tx_r, tx_p, c);
          if (c[OriDrvLinkCntBwd] < LinkRetryLimit - 1 || c[7] != 1) begin
            fail($sformatf(
                 "%0d backward-word errors counted, failed bit %0d", c[OriDrvLinkCntBwd], c[7]));
          end
        end
        env.drv.node_read(tx_r, 'h200, v);
        if ((v & 'h10) == 0) fail($sformatf("ERR_STATUS 0x%0h without the link bit", v));
        env.drv.err_group(group);
        if (((group >> tx_r) & 1) == 0) fail($sformatf("ERR_GROUP 0x%0h", group));
        env.drv.link_status(rx_r, v);
        if (v != 0) fail($sformatf("receiver's LINK_STATUS (router %0d) reads 0x%0h", rx_r, v));
        env.drv.link_inj_disarm(rx_r, rx_p);
        // The service: the failed link's record.
        env.esb.expect_stuck(tx_r, tx_p);
        env.drv.irq_enable(1'b1, 1'b1);
        t0 = env.ctl.cycle;
        while (env.esb.n_stuck_records == 0 && env.ctl.cycle - t0 < 20000) begin
          @(posedge env.ctl.clk_noc);
        end
        if (env.esb.n_stuck_records == 0) fail("the interrupt service read no record of the link");
        env.irq.settle(20000);
        env.drv.link_status(tx_r, v);
        if (v != 0) fail($sformatf("LINK_STATUS 0x%0h after the service", v));
        env.drv.link_failed(tx_r, v);
        if (v != (1 << tx_p)) fail($sformatf("LINK_FAILED reads 0x%0h after the service", v));
      end
    join
    drain(200000);
    $display("%0t STUCK traffic of the other pairs done: %0d transactions", $time, env.sb.n_txn);
    // The pairs that cross the failed link, whose backward path works again.
    vseq2.run();
    drain(200000);
    $display("%0t STUCK traffic across the failed link done: %0d transactions in total", $time,
             env.sb.n_txn);
  endtask

endclass
