// ori_top_err_prelink_test (top_err_prelink_edge): a double-bit error before the replay buffer
// on a router-to-router link with retry ends in the error path of one transaction, never in a
// NACK loop or a failed link (link document, "Errors that enter the link"; reliability
// document, injection site before the replay buffer). No other traffic runs, so the armed
// injection hits a flit of the test's own transaction. Manager m = 0 and an AXI4 SI s at the
// far end of the fabric; the link is the first router output port 1 .. 4 on the model's route
// of the case's VC. Every injection is armed through the driver (INJ_CTRL[4] set) and
// predicted by the error scoreboard (the model's routes, syndrome and link pair).
//   H: a two-bit header flip on VC2 at that link's sender, then read R1 and read R2 of another
//      ID from m to s: R1's AR is discarded at the receiving input port (ErrHdrUncorr there)
//      and answered SLVERR by the MI timeout, R2 right behind it completes OKAY with its data.
//   P: a two-bit payload flip on VC0 at the link of the R path from s to m, then one 16-beat
//      read R3: the receiving router poisons the flit (ErrPlUncorr there); R3 is the only
//      transaction answered SLVERR, on one beat (a poisoned R beat) or on every beat (an R
//      head that cannot be attributed, answered by the timeout), as the architecture gives.
// After each case, on that link: the retry and replayed-flit counters of the sender and the
// header and payload link-error counters of the receiver (LINK_CNT) have not moved,
// LINK_FAILED and LINK_STATUS of every node read zero (no link failure, no link-layer record
// in any interrupt service), the capture read by the interrupt service is the prediction, and
// 8 further reads over the same link complete OKAY (the link still carries traffic). The error
// scoreboard's final check reads every error and link counter of the fabric against its
// predictions.
class ori_top_err_prelink_test extends ori_top_base_test;

  localparam int unsigned MiLimit = 1024;  // ticks
  localparam int unsigned Prescale = 7;  // a tick every 8 NoC cycles

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  // The last AXI4 SI of the fabric.
  function int unsigned far_si();
    int unsigned f;
    f = 0;
    for (int unsigned s = 0; s < cfg.num_si; s++) if (!cfg.si_lite[s]) f = s;
    return f;
  endfunction

  // The first router output port 1 .. 4 on the route from router src to router dst.
  function bit find_link(int unsigned src, int unsigned dst, output int unsigned r,
                         output int unsigned p);
    for (int unsigned n = 0; n < cfg.num_routers; n++) begin
      for (int unsigned q = 1; q <= 4; q++) begin
        if (env.esb.link_present(n, q) && env.esb.path_uses(src, dst, n, q)) begin
          r = n;
          p = q;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Link counters of the link (tx_r, tx_p) -> (rx_r, rx_p): {retries, replayed flits} of the
  // sender, {uncorrectable headers, uncorrectable payloads} of the receiver (LINK_CNT k 5, 6,
  // 2, 3).
  task link_snapshot(ori_top_inj x, output int snap[4]);
    int cnt[8];
    env.drv.link_port_counts(x.tx_router, x.tx_port, cnt);
    snap[0] = cnt[5];
    snap[1] = cnt[6];
    env.drv.link_port_counts(x.rx_router, x.rx_port, cnt);
    snap[2] = cnt[2];
    snap[3] = cnt[3];
  endtask

  // The link stayed up and quiet: the snapshot unchanged, no failed link, no link-layer
  // status on any node, no link-layer record in the interrupt service since n_rec.
  task check_link(string what, ori_top_inj x, int snap0[4], int unsigned n_rec);
    int    after[4];
    int    v;
    string names[4];
    names = '{"retries", "replayed flits", "LinkErrHdr count", "LinkErrPl count"};
    link_snapshot(x, after);
    for (int k = 0; k < 4; k++) begin
      if (after[k] != snap0[k]) begin
        fail($sformatf(
             "%s: %s moved from %0d to %0d on %s", what, names[k], snap0[k], after[k], x.sprint()));
      end
    end
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      env.drv.link_failed(r, v);
      if (v != 0) fail($sformatf("%s: LINK_FAILED of router %0d reads 0x%0h", what, r, v));
      env.drv.link_status(r, v);
      if (v != 0) fail($sformatf("%s: LINK_STATUS of router %0d reads 0x%0h", what, r, v));
    end
    if (env.esb.n_link_records != n_rec) begin
      fail($sformatf(
           "%s: %0d link-layer records in the interrupt service",
           what,
           env.esb.n_link_records - n_rec
           ));
    end
    $display(
        "%0t PRELINK %s: link %0d/%0d -> %0d/%0d: retries %0d, replayed %0d, %s %0d, %s %0d %s",
        $time, what, x.tx_router, x.tx_port, x.rx_router, x.rx_port, after[0], after[1],
        "LinkErrHdr", after[2], "LinkErrPl", after[3], "(unchanged), no link failed");
  endtask

  // 8 reads from m to s over the same link after the case: all OKAY.
  task still_up(string what, int unsigned m, int unsigned s);
    ori_axi_item rd[$];
    for (int unsigned i = 0; i < 8; i++) begin
      rd.push_back(incr_to(m, s, i % 4, 1'b0, 3, 64'(i) * 64));
      env.send(m, rd[$]);
    end
    foreach (rd[i]) begin
      wait_done(rd[i], 50000);
      foreach (rd[i].resp[k]) begin
        if (rd[i].resp[k] != ori_pkg::AxiRespOkay) begin
          fail($sformatf("%s: read %s after the case not OKAY", what, rd[i].sprint()));
          break;
        end
      end
    end
  endtask

  task case_h(int unsigned m, int unsigned s);
    ori_axi_item r1;
    ori_axi_item r2;
    ori_top_inj  x;
    int unsigned lr;
    int unsigned lp;
    int          v;
    int          snap0 [4];
    int unsigned n_rec;
    if (!find_link(cfg.mi_router[m], cfg.si_router[s], lr, lp)) begin
      fail("H: no router-to-router link on the request path");
      return;
    end
    x = env.esb.make(lr, lp, 2, 1'b1, 1'b1, env.esb.rand_mask(cfg.flit.hdr_cw_w, 1'b1), 1'b1);
    link_snapshot(x, snap0);
    n_rec = env.esb.n_link_records;
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    r1 = incr_to(m, s, 3, 1'b0, 3);
    r2 = incr_to(m, s, 4, 1'b0, 3);
    env.send(m, r1);
    env.send(m, r2);
    wait_done(r2, 100000);
    wait_done(r1, 200000);
    drain(200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) begin
      fail("H: the injection never fired");
      return;
    end
    env.esb.on_fire(x, env.ctl.cycle);
    if (r2.resp.size() == 0 || r2.resp[0] != ori_pkg::AxiRespOkay) fail("H: R2 not OKAY");
    if (r1.resp.size() == 0 || r1.resp[0] != ori_pkg::AxiRespSlverr) fail("H: R1 not SLVERR");
    wait_captured(x);
    if (!x.captured) fail("H: the capture read by the interrupt service is not the prediction");
    $display("%0t PRELINK H: %s; R1 %s, R2 %s", $time, x.sprint(), r1.sprint(), r2.sprint());
    env.irq.settle(40000);
    check_link("H", x, snap0, n_rec);
    still_up("H", m, s);
  endtask

  task case_p(int unsigned m, int unsigned s);
    ori_axi_item r3;
    ori_top_inj  x;
    int unsigned lr;
    int unsigned lp;
    int          v;
    int          snap0 [4];
    int unsigned n_rec;
    int unsigned n_err;
    if (!find_link(cfg.si_router[s], cfg.mi_router[m], lr, lp)) begin
      fail("P: no router-to-router link on the response path");
      return;
    end
    x = env.esb.make(lr, lp, 0, 1'b0, 1'b1, env.esb.rand_mask(cfg.flit.pl_cw_w, 1'b1), 1'b1);
    link_snapshot(x, snap0);
    n_rec = env.esb.n_link_records;
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    r3 = incr_to(m, s, 5, 1'b0, 15);
    env.send(m, r3);
    wait_done(r3, 200000);
    drain(200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) begin
      fail("P: the injection never fired");
      return;
    end
    env.esb.on_fire(x, env.ctl.cycle);
    n_err = 0;
    foreach (r3.resp[k]) if (r3.resp[k] != ori_pkg::AxiRespOkay) n_err++;
    if (n_err != 1 && n_err != r3.beats()) begin
      fail($sformatf(
           "P: R3 has %0d SLVERR beats of %0d: neither one beat nor a timeout", n_err, r3.beats()));
    end
    wait_captured(x);
    if (!x.captured) fail("P: the capture read by the interrupt service is not the prediction");
    $display("%0t PRELINK P: %s; R3 %s, %0d SLVERR beats", $time, x.sprint(), r3.sprint(), n_err);
    env.irq.settle(40000);
    check_link("P", x, snap0, n_rec);
    still_up("P", m, s);
  endtask

  virtual task body();
    int unsigned m;
    int unsigned s;
    if (!cfg.link_retry) fail("the fabric has no link layer: this test needs the edge fabric");
    env.drv.timeout_setup(MiLimit, Prescale);
    env.esb.expect_timeouts();
    m = 0;
    s = far_si();
    $display("%0t PRELINK manager %0d (router %0d), SI %0d (router %0d)", $time, m,
             cfg.mi_router[m], s, cfg.si_router[s]);
    case_h(m, s);
    case_p(m, s);
    drain(200000);
  endtask

endclass
