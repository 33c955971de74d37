// ori_lr_env: environment of the link-pair bench. One step per rising clock edge:
//   1. the cycle that ended is checked: every output of both modules against the reference
//      model's prediction for it (ori_model_link over DPI: credit_avail_o, the forward link
//      register {lnk, valid} with the marks pre_hdr, pre_pl and its flit (with the damage it
//      was offered with), enter_valid_o, both fire outputs, both event
//      outputs, perf_o, acc_o, the backward register); the flit the receiver accepted goes to
//      the scoreboard (model-independent: once, in order per VC, corrected codewords) and,
//      unless discarded, into the sink's buffer;
//   2. the next cycle is prepared: the sink's departures and discards, the injector's flips
//      (chosen on the model's view of the words the cycle carries), the model's outputs for
//      the cycle, the source's grant (on the model's credit_avail), the damage before the
//      sender of the granted flit (injector take_pre) and the offer (the flit as offered, its
//      damage told to the model), the model's end-of-cycle step; all driven for the cycle.
// Reset: reset_dut(n) holds rst_n low for n cycles; model, source, sink, scoreboard and
// injector restart, and what was in flight is forgotten.
//   drain(timeout, where)  stop adding traffic, wait until every expected flit was accepted,
//                          the sink is empty and the link has settled; then check the totals
//   counters: design totals (retries, replayed flits, events by kind) and the model's
// With +check_busy each cycle also checks both busy_o outputs against the link document's
// conditions (only in the link_retry_busy_* tests).
// The first mismatches are printed; every mismatch counts as an error.
class ori_lr_env;
  virtual ori_lr_if vif;
  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned cfg_idx;
  int unsigned depth;
  int unsigned cred_w;
  int unsigned lookahead;
  int h;
  int unsigned fwd_w;
  int unsigned bwd_w;
  ori_lr_source src;
  ori_lr_sink snk;
  ori_lr_sb sb;
  ori_lr_injector inj;
  int errors;
  int mismatches;
  int rst_left;
  longint unsigned cyc;
  int unsigned quiet;
  // Prediction and inputs of the cycle being driven
  bit have_pred;
  int p[LmFwdPreMaskPl0+3];
  int p_offer_id;
  int p_commit;
  logic [NumVc-1:0] p_consume;
  logic [NumVc-1:0] p_disc_sel;
  logic [NumVc-1:0] p_leave;
  int p_occupied;
  int p_drop;
  logic [31:0] last_good_bwd;
  logic [31:0] prev_lnk;
  longint unsigned busy_low_tx;
  longint unsigned busy_low_rx;
  // Design totals
  longint unsigned d_retry;
  longint unsigned d_replay;
  longint unsigned d_rx_evt[8];
  longint unsigned d_tx_evt[8];
  longint unsigned d_fail_cycles;
  longint unsigned m_acc_cls[7];  // model class, accepted
  longint unsigned inflight[NumVc];
  longint unsigned checked_cycles;
  bit trace;
  bit check_busy;

  function new(int unsigned cfg_index, int unsigned rx_depth, int unsigned cum_w,
               int unsigned lookahead_cycles, virtual ori_lr_if lr_vif);
    this.vif = lr_vif;
    this.cfg_idx = cfg_index;
    this.c = ori_tb_flit_pkg::tb_cfg(cfg_index);
    this.depth = rx_depth;
    this.cred_w = cum_w;
    this.lookahead = lookahead_cycles;
    this.h =
        ori_model_link_new(int'(cfg_index), int'(rx_depth), int'(cum_w), int'(lookahead_cycles));
    // Codeword widths of the link document: data bits plus the SECDED check bits.
    this.fwd_w = NumVc + 3 + 3 + ori_tb_flit_pkg::secded_r(NumVc + 3 + 3);
    this.bwd_w = NumVc * cum_w + 3 + 2 + ori_tb_flit_pkg::secded_r(NumVc * cum_w + 3 + 2);
    this.errors = 0;
    this.mismatches = 0;
    this.rst_left = 0;
    this.cyc = 0;
    this.trace = $test$plusargs("trace_inj");
    this.check_busy = $test$plusargs("check_busy");
    if (h < 0) fail("reference model refused the pair's parameters");
    src = new(c, lookahead_cycles);
    snk = new(rx_depth);
    sb  = new(c);
    inj = new(c, fwd_w, bwd_w, NumVc * cum_w + 3);
    clear();
  endfunction

  function void fail(string msg);
    $error("env cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function void mismatch(string what, int got, int exp);
    mismatches++;
    if (mismatches <= 20) begin
      $error("cycle %0d: %s: design %0h, model %0h", cyc, what, got, exp);
    end
  endfunction

  function void clear();
    void'(ori_model_link_reset(h));
    src.clear();
    snk.clear();
    sb.clear();
    inj.clear();
    have_pred     = 1'b0;
    quiet         = 0;
    last_good_bwd = '0;
    prev_lnk      = '0;
    d_retry       = 0;
    d_replay      = 0;
    foreach (d_rx_evt[k]) begin
      d_rx_evt[k] = 0;
      d_tx_evt[k] = 0;
    end
    d_fail_cycles = 0;
    foreach (m_acc_cls[k]) m_acc_cls[k] = 0;
    for (int v = 0; v < NumVc; v++) inflight[v] = 0;
  endfunction

  task start();
    vif.rst_n <= 1'b0;
    drive_idle();
    fork
      forever begin
        @(posedge vif.clk_i);
        step();
      end
    join_none
  endtask

  task reset_dut(int n);
    rst_left = n;
    while (rst_left > 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  function void drive_idle();
    vif.consume   <= '0;
    vif.nxt_valid <= '0;
    vif.nxt_flit  <= '0;
    vif.flit_flip <= '0;
    vif.tx_inj    <= '0;
    vif.rx_inj    <= '0;
    vif.leave     <= '0;
    vif.disc_sel  <= '0;
    vif.ctrl_mask <= '0;
    vif.flit_mask <= '0;
    vif.bwd_mask  <= '0;
    vif.occupancy <= '0;
    vif.settled   <= 1'b0;
  endfunction

  function void step();
    if (have_pred) check_cycle();
    cyc++;
    if (rst_left > 0) begin
      rst_left--;
      vif.rst_n <= 1'b0;
      clear();
      drive_idle();
      return;
    end
    vif.rst_n <= 1'b1;
    begin_cycle();
  endfunction

  // ------------------------------------------------------------------------------------------
  // Check of the cycle that ended (cyc)
  // ------------------------------------------------------------------------------------------
  function int evt_word(ori_pkg::link_evt_t e);
    return (int'(e.kind) << 16) | (int'(e.exp_seq) << 8) | int'(e.rcv_seq);
  endfunction

  function void check_cycle();
    ori_tb_flit_pkg::flit_vec_t exp_flit;
    ori_tb_flit_pkg::flit_vec_t fmask;
    int                         v;
    int                         ev;
    bit                         tx_busy_req;
    checked_cycles++;
    fmask = ori_tb_flit_pkg::flit_mask(c);
    // Sender
    if (int'(vif.credit_avail) != p[LmCreditAvail]) begin
      mismatch("credit_avail_o", int'(vif.credit_avail), p[LmCreditAvail]);
    end
    if (int'(vif.tx_ctrl) != p[LmFwdCtrl]) begin
      mismatch("out_fwd_o {lnk, valid}", int'(vif.tx_ctrl), p[LmFwdCtrl]);
    end
    if (p[LmFwdId] >= 0) begin
      exp_flit = src.flits[p[LmFwdId]] ^ ((ori_tb_flit_pkg::flit_vec_t'(p[LmFwdFlipHdr])
          << c.pl_cw_w) | ori_tb_flit_pkg::flit_vec_t'({p[LmFwdFlipPl0+2], p[LmFwdFlipPl0+1],
                                                         p[LmFwdFlipPl0]}));
      // The damage the flit was offered with, as the model holds it in its replay buffer.
      exp_flit ^= (ori_tb_flit_pkg::flit_vec_t'(p[LmFwdPreMaskHdr]) << c.pl_cw_w) |
          ori_tb_flit_pkg::flit_vec_t'({p[LmFwdPreMaskPl0+2], p[LmFwdPreMaskPl0+1],
                                        p[LmFwdPreMaskPl0]});
      if (((vif.tx_flit ^ exp_flit) & fmask) != '0) begin
        mismatches++;
        if (mismatches <= 20) begin
          $error("cycle %0d: out_fwd_o.flit %h, model flit %0d %h", cyc, vif.tx_flit & fmask,
                 p[LmFwdId], exp_flit & fmask);
        end
      end
    end
    if (int'(vif.enter_valid) != (p_commit & 7)) begin
      mismatch("enter_valid_o", int'(vif.enter_valid), p_commit & 7);
    end
    if (int'(vif.tx_fire) != ((p_commit >> 3) & 1)) begin
      mismatch("sender link_inj_fire_o", int'(vif.tx_fire), (p_commit >> 3) & 1);
    end
    ev = (p[LmTxKind] << 16) | (p[LmTxKind] != 0 ? ((p[LmTxExp] << 8) | p[LmTxRcv]) : 0);
    if ((vif.tx_evt.kind == ori_pkg::LinkErrNone ? 0 : evt_word(vif.tx_evt)) != ev) begin
      mismatch("sender evt_o {kind, exp_seq, rcv_seq}", evt_word(vif.tx_evt), ev);
    end
    if ({vif.tx_perf.retry, vif.tx_perf.replay, vif.tx_perf.failed} !=
        3'({p[LmRetry] != 0, p[LmReplay] != 0, p[LmFailed] != 0})) begin
      mismatch("perf_o {retry, replay, failed}", int'({
               vif.tx_perf.retry, vif.tx_perf.replay, vif.tx_perf.failed}),
               (p[LmRetry] << 2) | (p[LmReplay] << 1) | p[LmFailed]);
    end
    // Receiver
    if (int'(vif.acc) != p[LmAcc]) mismatch("acc_o", int'(vif.acc), p[LmAcc]);
    ev = (p[LmRxKind] << 16) | (p[LmRxKind] != 0 ? ((p[LmRxExp] << 8) | p[LmRxRcv]) : 0);
    if ((vif.rx_evt.kind == ori_pkg::LinkErrNone ? 0 : evt_word(vif.rx_evt)) != ev) begin
      mismatch("receiver evt_o {kind, exp_seq, rcv_seq}", evt_word(vif.rx_evt), ev);
    end
    if (int'(vif.rx_bwd) != p[LmBwd]) mismatch("in_bwd_o.lnk", int'(vif.rx_bwd), p[LmBwd]);
    if (int'(vif.rx_fire) != ((p_commit >> 4) & 1)) begin
      mismatch("receiver link_inj_fire_o", int'(vif.rx_fire), (p_commit >> 4) & 1);
    end
    // Clock-gate activity (link document, "Module ports"), with +check_busy: busy_o must be set
    // while the replay buffer holds an entry or the backward word differs from the last good
    // one (sender), and while dropping, with a credit due, or with the forward lnk field changed
    // since the previous cycle (receiver).
    tx_busy_req = (p_occupied != 0) || (32'(p[LmBwdWire]) != last_good_bwd);
    if (check_busy && vif.tx_busy !== 1'b1 && tx_busy_req) begin
      busy_low_tx++;
      mismatch($sformatf(
               "sender busy_o low: %0d entries held, backward word %h, last good %h",
               p_occupied,
               p[LmBwdWire],
               last_good_bwd
               ), int'(vif.tx_busy), 1);
    end
    if (check_busy && vif.rx_busy !== 1'b1 && (p_drop != 0 || p_leave != '0 || vif.disc != '0 ||
                                 (vif.wire_ctrl >> NumVc) != prev_lnk)) begin
      busy_low_rx++;
      mismatch("receiver busy_o low while dropping, with a credit due or a changed lnk",
               int'(vif.rx_busy), 1);
    end
    if (p[LmBwdBad] == 0) last_good_bwd = 32'(p[LmBwdWire]);
    prev_lnk = vif.wire_ctrl >> NumVc;
    // Design totals
    if (vif.tx_perf.retry) d_retry++;
    if (vif.tx_perf.replay) d_replay++;
    if (vif.tx_perf.failed) d_fail_cycles++;
    if (!$isunknown(vif.rx_evt.kind)) d_rx_evt[int'(vif.rx_evt.kind)]++;
    if (!$isunknown(vif.tx_evt.kind)) d_tx_evt[int'(vif.tx_evt.kind)]++;
    // Accepted flit: scoreboard and buffer, from the design's own accept
    if (p[LmAcc] != 0 && p[LmCls] >= 0 && p[LmCls] < 7) m_acc_cls[p[LmCls]]++;
    if (vif.acc === 1'b1) begin
      v = -1;
      for (int u = 0; u < NumVc; u++) if (vif.wire_valid[u]) v = u;
      if (v < 0 || !$onehot(vif.wire_valid)) begin
        fail($sformatf("acc_o with valid %b", vif.wire_valid));
      end else begin
        sb.on_accept(v, vif.wire_flit, cyc);
        if (inflight[v] == 0) fail($sformatf("VC %0d: flit accepted that was never granted", v));
        else inflight[v]--;
        if (vif.disc[v]) snk.note_discard(v);
        else snk.write(v, cyc);
      end
    end
    for (int u = 0; u < NumVc; u++) if (p_consume[u]) inflight[u]++;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Preparation of the next cycle (cyc)
  // ------------------------------------------------------------------------------------------
  function void begin_cycle();
    logic                       [NumVc-1:0] leave;
    logic                       [NumVc-1:0] disc_sel;
    logic                       [NumVc-1:0] consume;
    logic                       [NumVc-1:0] nxt_valid;
    logic                       [NumVc-1:0] disc;
    int                                     offer_id;
    int                                     rc;
    bit                                     busy;
    logic                       [     31:0] pre_h;
    ori_tb_flit_pkg::cw_vec_t               pre_p;
    ori_tb_flit_pkg::flit_vec_t             offered;
    leave    = snk.leave(cyc);
    disc_sel = snk.disc_select();
    // What the cycle carries, before flips
    void'(ori_model_link_eval(h, 0, 0, 0, 0, 0, 0));
    inj.flit_pre = ori_model_link_out(h, LmFwdPreMaskHdr) != 0 ||
        ori_model_link_out(h, LmFwdPreMaskPl0) != 0 || ori_model_link_out(h, LmFwdPreMaskPl0 + 1) !=
        0 || ori_model_link_out(h, LmFwdPreMaskPl0 + 2) != 0;
    inj.flit_flipped = ori_model_link_out(h, LmFwdFlipHdr) != 0 ||
        ori_model_link_out(h, LmFwdFlipPl0) != 0 || ori_model_link_out(h, LmFwdFlipPl0 + 1) != 0 ||
        ori_model_link_out(h, LmFwdFlipPl0 + 2) != 0 || inj.flit_pre;
    inj.exp_current = ori_model_link_out(h, LmCurrent) != 0 &&
        ((ori_model_link_out(h, LmFwdCtrl) >> NumVc) & 7) == ori_model_link_stat(h, LsExp);
    inj.choose(ori_model_link_out(h, LmFwdId), ori_model_link_out(h, LmReplay) != 0,
               32'(ori_model_link_out(h, LmBwd)), cyc);
    void'(ori_model_link_eval(
        h,
        int'(inj.ctrl_mask),
        int'(inj.hdr_mask),
        int'(inj.pl_mask[31:0]),
        int'(inj.pl_mask[63:32]),
        int'(inj.pl_mask[95:64]),
        int'(inj.bwd_mask)
    ));
    for (int f = 0; f < LmFwdPreMaskPl0 + 3; f++) p[f] = ori_model_link_out(h, f);
    p_occupied = ori_model_link_stat(h, LsOccupied);
    p_drop     = ori_model_link_stat(h, LsExp + 1);
    src.grant(p[LmCreditAvail], consume, offer_id);
    nxt_valid = '0;
    if (offer_id >= 0) nxt_valid[src.vc_of(offer_id)] = 1'b1;
    // Damage before the sender of the flit granted now; the scoreboard expects it as offered.
    if (consume != '0) begin
      inj.take_pre(pre_h, pre_p, cyc);
      if (pre_h != '0 || pre_p != '0) begin
        src.pre_hdr[src.next_id-1] = pre_h;
        src.pre_pl[src.next_id-1]  = pre_p;
      end
    end
    for (int u = 0; u < NumVc; u++) if (consume[u]) sb.expect_flit(u, src.offered(src.next_id - 1));
    if (offer_id >= 0 && src.pre_hdr.exists(offer_id)) begin
      void'(ori_model_link_set_pre(
          h,
          int'(src.pre_hdr[offer_id]),
          int'(src.pre_pl[offer_id][31:0]),
          int'(src.pre_pl[offer_id][63:32]),
          int'(src.pre_pl[offer_id][95:64])
      ));
    end
    offered = (offer_id >= 0) ? src.offered(offer_id) : '0;
    disc    = '0;
    if (p[LmAcc] != 0) disc[p[LmAccVc]] = disc_sel[p[LmAccVc]];
    rc = ori_model_link_commit(
        h,
        int'(consume),
        int'(nxt_valid),
        offer_id,
        (offer_id >= 0) ? src.hdr[offer_id] : 0,
        int'(inj.flip_hdr),
        int'(inj.flip_pl[31:0]),
        int'(inj.flip_pl[63:32]),
        int'(inj.flip_pl[95:64]),
        int'(inj.fwd_arm),
        int'(inj.fwd_inj_mask),
        int'(inj.bwd_arm),
        int'(inj.bwd_inj_mask),
        int'(leave),
        int'(disc)
    );
    if (rc < 0) fail($sformatf("reference model: %s", ori_model_link_error(h)));
    if (trace && (inj.ctrl_mask | inj.hdr_mask | inj.bwd_mask | inj.flip_hdr) != '0 ||
        trace && (inj.pl_mask | inj.flip_pl) != '0 || trace && (inj.fwd_arm || inj.bwd_arm)) begin
      $display(
          "trace cycle %0d: word id %0d, wire ctrl %h hdr %h pl %h bwd %h; flip hdr %h pl %h%s%s",
          cyc, p[LmFwdId], inj.ctrl_mask, inj.hdr_mask, inj.pl_mask, inj.bwd_mask, inj.flip_hdr,
          inj.flip_pl, inj.fwd_arm ? " fwd_arm" : "", inj.bwd_arm ? " bwd_arm" : "");
    end
    p_commit   = rc;
    p_consume  = consume;
    p_disc_sel = disc_sel;
    p_leave    = leave;
    p_offer_id = offer_id;
    have_pred  = 1'b1;
    inj.fired(3'(rc & 7), ((rc >> 3) & 1) != 0, ((rc >> 4) & 1) != 0, cyc);
    // Settled: nothing granted and not accepted, no credit due, no flip, for six cycles (one
    // credit loop of four and margin).
    busy = (consume != '0) || (leave != '0) || (disc != '0) || (inj.bwd_mask != '0) ||
        inj.bwd_arm || !src.pipe_empty() || (p[LmAcc] != 0);
    for (int u = 0; u < NumVc; u++) if (inflight[u] != 0) busy = 1'b1;
    quiet = busy ? 0 : quiet + 1;
    // Drive the cycle
    vif.consume <= consume;
    vif.nxt_valid <= nxt_valid;
    vif.nxt_flit <= offered;
    vif.flit_flip     <= (ori_tb_flit_pkg::flit_vec_t'(inj.flip_hdr) << c.pl_cw_w) |
        ori_tb_flit_pkg::flit_vec_t'(inj.flip_pl);
    vif.tx_inj <= '{
        fwd_arm: inj.fwd_arm,
        fwd_mask: inj.fwd_inj_mask,
        bwd_arm: 1'b0,
        bwd_mask: '0
    };
    vif.rx_inj <= '{
        fwd_arm: 1'b0,
        fwd_mask: '0,
        bwd_arm: inj.bwd_arm,
        bwd_mask: inj.bwd_inj_mask
    };
    vif.leave <= leave;
    vif.disc_sel <= disc_sel;
    vif.ctrl_mask <= inj.ctrl_mask;
    vif.flit_mask     <= (ori_tb_flit_pkg::flit_vec_t'(inj.hdr_mask) << c.pl_cw_w) |
        ori_tb_flit_pkg::flit_vec_t'(inj.pl_mask);
    vif.bwd_mask <= inj.bwd_mask;
    for (int u = 0; u < NumVc; u++) vif.occupancy[u] <= 8'(snk.occupancy(u));
    vif.settled <= (quiet >= 6);
  endfunction

  // ------------------------------------------------------------------------------------------
  // End of a phase
  // ------------------------------------------------------------------------------------------
  function bit drained();
    return src.queued() == 0 && src.pipe_empty() && sb.pending() == 0 && snk.empty() &&
        inj.idle() && quiet >= 8;
  endfunction

  task drain(int timeout, string where);
    int          waited;
    int unsigned auto_pct;
    auto_pct     = src.auto_pct;
    src.auto_pct = 0;
    inj.fwd_pct  = 0;
    inj.bwd_pct  = 0;
    waited       = 0;
    while (!drained() && waited < timeout) begin
      @(posedge vif.clk_i);
      waited++;
    end
    if (!drained()) begin
      fail($sformatf(
           "%s: not drained after %0d cycles: %0d queued, %0d expected, sink %0s, injector %0s",
           where,
           timeout,
           src.queued(),
           sb.pending(),
           snk.empty() ? "empty" : "not empty",
           inj.idle() ? "idle" : "busy"
           ));
    end
    for (int v = 0; v < NumVc; v++) begin
      if (ori_model_link_stat(h, LsCredits + v) != int'(depth)) begin
        fail($sformatf(
             "%s: model credits of VC %0d at %0d of %0d",
             where,
             v,
             ori_model_link_stat(
                 h, LsCredits + v
             ),
             depth
             ));
      end
    end
    src.auto_pct = auto_pct;
  endtask

  // Design totals against the model's (the per-cycle check has already compared every
  // pulse; this reports the figures).
  function void report(string name);
    int m_retry;
    int m_replay;
    m_retry  = ori_model_link_stat(h, LsRetries);
    m_replay = ori_model_link_stat(h, LsReplayed);
    if (int'(d_retry) != m_retry)
      fail($sformatf("%s: %0d retries, model %0d", name, d_retry, m_retry));
    if (int'(d_replay) != m_replay) begin
      fail($sformatf("%s: %0d replayed flits, model %0d", name, d_replay, m_replay));
    end
    $display("%s: %0d cycles checked, %0d flits accepted (%0d corrected), %0d retries, %0d %s",
             name, checked_cycles, sb.accepted[0] + sb.accepted[1] + sb.accepted[2], sb.corrected,
             d_retry, d_replay, "replayed flits");
    $display("%s: receiver events ctrl %0d seq %0d hdr %0d pl %0d; sender bwd %0d fail %0d", name,
             d_rx_evt[1], d_rx_evt[2], d_rx_evt[3], d_rx_evt[4], d_tx_evt[5], d_tx_evt[6]);
    $display("%s: wire flips forward %0d backward %0d; %0d mismatches against the model", name,
             inj.wire_fwd_hits, inj.wire_bwd_hits, mismatches);
    $display("%s: %0d flits offered with damage; accepted by class (model): 4b %0d 4d %0d 4e %0d",
             name, inj.pre_hits, m_acc_cls[ClsHdrPre], m_acc_cls[ClsPlPoison], m_acc_cls[ClsPlPre]);
  endfunction

  function int total_errors();
    return errors + mismatches + sb.errors + snk.errors;
  endfunction

endclass
