// ori_top_link_regs_test: the link-layer log's registers at the top level through the driver
// (top_link_regs_edge; reliability specification, "Link-layer log"; link document). With the
// error interrupt disabled, so that the test reads every capture itself:
//   1. reset state: on every node LINK_STATUS, LINK_FAILED, LINK_CAP and every link counter
//      of every present port read zero;
//   2. injection registers of every present port of routers 0, 5 and the last: LINK_INJ_FWD
//      and LINK_INJ_BWD store all 32 bits (two patterns written and read back),
//      LINK_INJ_CTRL keeps its every bits without an arm; the
//      registers of an absent port read zero after a write; unmapped offsets (0xC10, word 7
//      of a counter block, word 3 of an injection block, 0xD60) and a write to LINK_FAILED
//      answer an error;
//   3. first-error capture of a forward control-word error: on a link that has carried no
//      flit (the link named by +top_link_router / +top_link_port, default router 0 East), one
//      random bit of the next flit word's control codeword; one write of the MI there to an
//      SI whose request crosses the link (model routes). Expected (link document, model
//      pair): at the receiver LINK_STATUS captured, LINK_CAP kind LinkErrCtrl, the
//      receiver's log port, expected sequence number 0, received 0; ERR_STATUS.link and the
//      ERR_GROUP bit; at the sender one replay started; the write completes OKAY;
//   4. write-1-to-clear: writing 0 and writing the overflow bit leave the capture; writing
//      captured clears it (LINK_CAP reads 0, ERR_STATUS.link clear); LINK_CLEAR zeroes the
//      node's counters and leaves LINK_STATUS as it is;
//   5. a backward-word error on the same link, with a bit of the sequence field: at the
//      sender LINK_CAP kind LinkErrBwd, the sender's log port, and received = expected XOR
//      the mask's sequence bits (the link is idle: the sender's oldest unacknowledged number
//      is the receiver's expected one), armed while the receiving router is idle;
//   6. an uncorrectable payload on the same link (flit injection, two bits): LinkErrPl at the
//      receiver with received = expected, a replay at the sender, no error-log count, and the
//      read completes OKAY with its data;
// then the error interrupt is enabled, and the base test's end checks every counter of every
// node (error log and link log) against the model through the driver.
class ori_top_link_regs_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  function bit [5:0] ports_of(int unsigned r);
    bit [5:0] ports;
    for (int unsigned p = 0; p < 6; p++) begin
      ports[p] = (p < 5) ? cfg.port_en[r][p] : (cfg.ep_kind[r] != 0);
    end
    return ports;
  endfunction

  task automatic expect_read(int unsigned r, int offset, int exp, string what);
    int v;
    env.drv.node_read(r, offset, v);
    if (v != exp)
      fail($sformatf(
           "%s: router %0d offset 0x%03h reads 0x%0h, expected 0x%0h", what, r, offset, v, exp));
  endtask

  task automatic expect_err(int unsigned r, bit write, int offset, string what);
    int v;
    int rc;
    env.drv.node_access(write, r, offset, 32'h5A5A_5A5A, v, rc);
    if (rc == 0)
      fail($sformatf(
           "%s: router %0d %s 0x%03h answered no error", what, r, write ? "write" : "read", offset
           ));
  endtask

  // Waits until the injection of log port p of router r has fired (its arm bits read 0).
  task automatic wait_link_fired(int unsigned r, int unsigned p, string what);
    int v;
    for (int n = 0; n < 200; n++) begin
      env.drv.link_inj_ctrl(r, p, v);
      if ((v & 5) == 0) return;
      repeat (10) @(posedge env.ctl.clk_noc);
    end
    fail($sformatf("%s: injection at router %0d port %0d never fired", what, r, p));
  endtask

  virtual task body();
    int unsigned        tx_r;
    int unsigned        tx_p;
    int unsigned        rx_r;
    int unsigned        rx_p;
    int unsigned        si;
    int unsigned        mi;
    int                 cnt    [6][7];
    int                 v;
    int                 cap;
    int                 seq_lo;
    int unsigned        absent;
    bit          [31:0] mask;
    bit                 found;
    ori_top_inj         x;
    ori_axi_item        it;
    tx_r = 0;
    tx_p = 2;
    void'($value$plusargs("top_link_router=%d", tx_r));
    void'($value$plusargs("top_link_port=%d", tx_p));
    if (!cfg.link_retry) begin
      fail("the fabric has no link layer (CFG_EP.link_retry 0)");
      return;
    end
    env.drv.irq_enable(1'b0, 1'b1);
    // 1. Reset state.
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      expect_read(r, ori_top_drv::LinkStatus, 0, "reset");
      expect_read(r, ori_top_drv::LinkFailed, 0, "reset");
      expect_read(r, ori_top_drv::LinkCap, 0, "reset");
      env.drv.link_counts(r, ports_of(r), cnt);
      for (int p = 0; p < 6; p++) begin
        for (int k = 0; k < 7; k++) begin
          if (cnt[p][k] != 0)
            fail($sformatf("reset: LINK_CNT %0d/%0d/%0d reads %0d", r, p, k, cnt[p][k]));
        end
      end
    end
    // 2. Injection registers, on the first, a middle and the last router.
    foreach (cfg.port_en[r]) begin
      if (r >= cfg.num_routers) break;
      if (r != 0 && r != 5 && r != cfg.num_routers - 1) continue;
      for (int p = 0; p < 6; p++) begin
        bit [31:0] pat;
        if (!ports_of(r) [p]) continue;
        for (int k = 0; k < 2; k++) begin
          pat = (k == 0) ? 32'hA5C3_0F96 ^ (32'(r) << 8) ^ 32'(p) : ~(32'h1234_5678 + 32'(p));
          env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p + 4, int'(pat));
          env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p + 8, int'(~pat));
          expect_read(r, ori_top_drv::LinkInjBase + 16 * p + 4, int'(pat), "LINK_INJ_FWD");
          expect_read(r, ori_top_drv::LinkInjBase + 16 * p + 8, int'(~pat), "LINK_INJ_BWD");
        end
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p, 'hA);
        expect_read(r, ori_top_drv::LinkInjBase + 16 * p, 'hA, "LINK_INJ_CTRL every bits");
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p, 0);
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p + 4, 0);
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p + 8, 0);
      end
    end
    absent = 0;
    for (int unsigned r = 0; r < cfg.num_routers && absent == 0; r++) begin
      for (int p = 1; p < 5; p++) begin
        if (ports_of(r) [p]) continue;
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p + 4, 'hFFFF);
        env.drv.node_write(r, ori_top_drv::LinkInjBase + 16 * p, 'h5);
        expect_read(r, ori_top_drv::LinkInjBase + 16 * p + 4, 0, "absent port LINK_INJ_FWD");
        expect_read(r, ori_top_drv::LinkInjBase + 16 * p, 0, "absent port LINK_INJ_CTRL");
        expect_read(r, ori_top_drv::LinkCntBase + 32 * p, 0, "absent port LINK_CNT");
        absent++;
        break;
      end
    end
    if (absent == 0) fail("no absent router port found");
    expect_err(0, 1'b0, 'hC10, "unmapped");
    expect_err(0, 1'b0, ori_top_drv::LinkCntBase + 28, "counter word 7");
    expect_err(0, 1'b0, ori_top_drv::LinkInjBase + 12, "injection word 3");
    expect_err(0, 1'b0, 'hD60, "beyond the injection blocks");
    expect_err(0, 1'b1, ori_top_drv::LinkFailed, "write to LINK_FAILED");
    expect_read(0, ori_top_drv::LinkStatus, 0, "after the register checks");
    // 3. Forward control-word error on a link that has carried no flit.
    if (!env.esb.link_present(tx_r, tx_p) || tx_p == 0 || tx_p == 5) begin
      fail($sformatf("router %0d port %0d is not a link between routers", tx_r, tx_p));
      return;
    end
    env.esb.link_rx(tx_r, tx_p, rx_r, rx_p);
    found = 1'b0;
    for (int unsigned m = 0; m < cfg.num_mi && !found; m++) begin
      for (int unsigned s = 0; s < cfg.num_si && !found; s++) begin
        if (env.esb.path_uses(
                cfg.mi_router[m], cfg.si_router[s], tx_r, tx_p
            ) && !cfg.mi_lite[m]) begin
          mi    = m;
          si    = s;
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      fail($sformatf("no MI-SI request path crosses router %0d port %0d", tx_r, tx_p));
      return;
    end
    $display("%0t LINKREGS link router %0d port %0d -> router %0d port %0d, MI %0d to SI %0d",
             $time, tx_r, tx_p, rx_r, rx_p, cfg.mi_router[mi], cfg.si_router[si]);
    mask = env.esb.rand_bit(cfg.link_fwd_cw_w);
    x    = env.esb.make_link(tx_r, tx_p, ori_top_inj::LinkFwd, mask);
    env.drv.link_inj_arm(tx_r, tx_p, 1, mask, 0, 0);
    it = incr_to(mi, si, 1, 1'b1, 3);
    env.send(mi, it);
    wait_done(it, 20000);
    wait_link_fired(tx_r, tx_p, "forward control word");
    env.esb.on_fire(x, env.ctl.cycle);
    repeat (200) @(posedge env.ctl.clk_noc);
    expect_read(rx_r, ori_top_drv::LinkStatus, 1, "control-word error: LINK_STATUS");
    expect_read(rx_r, ori_top_drv::LinkCap, 1 | (rx_p << 4), "control-word error: LINK_CAP");
    env.drv.node_read(rx_r, 'h200, v);
    if (v != 'h10) fail($sformatf("control-word error: ERR_STATUS reads 0x%0h, expected 0x10", v));
    env.drv.err_group(v);
    if (((v >> rx_r) & 1) == 0) fail($sformatf("control-word error: ERR_GROUP 0x%0h", v));
    env.drv.node_read(rx_r, ori_top_drv::LinkCntBase + 32 * int'(rx_p), v);
    if (v != 1) fail($sformatf("control-word error: %0d control-check errors counted", v));
    env.drv.node_read(tx_r, ori_top_drv::LinkCntBase + 32 * int'(tx_p) + 20, v);
    if (v != 1) fail($sformatf("control-word error: %0d replays started at the sender", v));
    // Read here, cleared below: no service record will show it.
    x.link_captured = 1'b1;
    // 4. Write-1-to-clear.
    env.drv.node_write(rx_r, ori_top_drv::LinkStatus, 0);
    expect_read(rx_r, ori_top_drv::LinkStatus, 1, "W1C: write 0");
    env.drv.node_write(rx_r, ori_top_drv::LinkStatus, 2);
    expect_read(rx_r, ori_top_drv::LinkStatus, 1, "W1C: write overflow only");
    expect_read(rx_r, ori_top_drv::LinkCap, 1 | (rx_p << 4), "W1C: capture kept");
    env.drv.node_write(rx_r, ori_top_drv::LinkClear, 1);
    env.esb.link_cleared(rx_r);
    env.drv.link_counts(rx_r, ports_of(rx_r), cnt);
    foreach (cnt[p, k]) begin
      if (cnt[p][k] != 0)
        fail($sformatf("LINK_CLEAR: LINK_CNT %0d/%0d reads %0d", p, k, cnt[p][k]));
    end
    expect_read(rx_r, ori_top_drv::LinkStatus, 1, "LINK_CLEAR leaves LINK_STATUS");
    env.drv.node_write(rx_r, ori_top_drv::LinkStatus, 1);
    expect_read(rx_r, ori_top_drv::LinkStatus, 0, "W1C: write captured");
    expect_read(rx_r, ori_top_drv::LinkCap, 0, "W1C: capture released");
    env.drv.node_read(rx_r, 'h200, v);
    if ((v & 'h10) != 0) fail($sformatf("ERR_STATUS 0x%0h: link bit after the clear", v));
    // 5. Backward-word error with a bit of the sequence field, the link idle.
    repeat (500) @(posedge env.ctl.clk_noc);
    seq_lo = 3 * int'(cfg.link_cred_w);
    mask   = 32'(1) << (seq_lo + $urandom_range(2));
    x      = env.esb.make_link(rx_r, rx_p, ori_top_inj::LinkBwd, mask);
    env.drv.link_inj_arm(rx_r, rx_p, 0, 0, 1, mask);
    wait_link_fired(rx_r, rx_p, "backward word");
    env.esb.on_fire(x, env.ctl.cycle);
    repeat (200) @(posedge env.ctl.clk_noc);
    env.drv.node_read(tx_r, ori_top_drv::LinkStatus, v);
    env.drv.node_read(tx_r, ori_top_drv::LinkCap, cap);
    if (v != 1 || (cap & 7) != 5 || ((cap >> 4) & 7) != int'(tx_p) ||
        (((cap >> 16) ^ (cap >> 24)) & 8'hFF) != int'(mask >> seq_lo)) begin
      fail($sformatf(
           "backward-word error (mask 0x%0h): sender LINK_STATUS 0x%0h LINK_CAP 0x%08h, %s%0d",
           mask,
           v,
           cap,
           "expected status 1, kind 5, port ",
           tx_p
           ));
    end
    env.drv.node_write(tx_r, ori_top_drv::LinkStatus, v);
    x.link_captured = 1'b1;
    // 6. Uncorrectable payload on the same link: replayed, not poisoned.
    x = env.esb.make(tx_r, tx_p, 2, 1'b0, 1'b1, env.esb.rand_mask(cfg.flit.pl_cw_w, 1'b1));
    env.drv.inj_arm(tx_r, tx_p, 2, 1'b0, x.hdr_mask, x.pl_mask);
    it = incr_to(mi, si, 2, 1'b0, 7);
    env.send(mi, it);
    wait_done(it, 20000);
    env.drv.inj_ctrl(tx_r, tx_p, v);
    if ((v & 1) != 0) fail("payload injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    repeat (200) @(posedge env.ctl.clk_noc);
    env.drv.node_read(rx_r, ori_top_drv::LinkStatus, v);
    env.drv.node_read(rx_r, ori_top_drv::LinkCap, cap);
    if (v != 1 || (cap & 7) != 4 || ((cap >> 4) & 7) != int'(rx_p) ||
        ((cap >> 16) & 8'hFF) != ((cap >> 24) & 8'hFF)) begin
      fail($sformatf(
           "payload error: receiver LINK_STATUS 0x%0h LINK_CAP 0x%08h, %s%0d, exp = rcv",
           v,
           cap,
           "expected status 1, kind 4, port ",
           rx_p
           ));
    end
    $display("%0t LINKREGS payload error captured: LINK_CAP 0x%08h", $time, cap);
    env.drv.irq_enable(1'b1, 1'b1);
    repeat (2000) @(posedge env.ctl.clk_noc);
  endtask

endclass
