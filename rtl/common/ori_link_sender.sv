// ori_link_sender: sending end of the link layer with retry (link document, "Sender").
// Link register out_fwd_o = {lnk = {chk, pre_pl, pre_hdr, gen, seq}, flit, valid}; replay
// buffer of ori_pkg::LinkReplayDepth entries in flops (index = sequence number modulo the
// depth), written beside the link register; go-back-N replay on a NACK of a new generation; the
// backward word's check, cumulative credits and acknowledgement; one credit counter per VC
// (reset to Depth, the receiver's buffer depth).
// Timing: a flit offered on nxt_* in cycle t is in the link register from t+1 unless a replay
// or backlog is pending, then it waits in the replay buffer. A backward word in cycle t is
// checked in t; its credits are usable, its entries free and a replay it starts under way
// from t+1 (the first replayed flit is on the link in t+2).
// Handshake: consume_i[v] only with credit_avail_o[v] (credit and replay-buffer room, register
// decodes); the matching flit follows on nxt_* Lookahead - 1 cycles later (asserted).
// Errors that enter the link (link document): a detector beside the replay-buffer write marks
// a new flit whose header or payload codeword is uncorrectable as offered (pre_hdr, pre_pl);
// the marks are kept in its entry and sent, under the control check bits, with every sending.
// Its path is in the cycle before the link register (stage 2 of the router), never stage 1.
// With PreExt set the unit gives the marks on nxt_pre_i instead (the NI injection port, whose
// offered flit is an encoder output: only its injection mask can make it uncorrectable).
// Injection: flit_flip_i on the flit entering the link register (enter_valid_o names its VC);
// link_inj_i.fwd_mask on the control codeword of a word carrying a flit, link_inj_fire_o in
// that cycle. The replay buffer keeps the flit as offered.
// Clock gate: wake_o, the backward word on the link differs from the last good one (a compare
// of the link wires with registers, for the gate enable's arrival term); busy_o, wake_o or
// entries held or a flit offered.
`include "ori_assert.svh"

module ori_link_sender #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   Depth      = 6,
    parameter  int unsigned   Lookahead  = 2,
    parameter  bit            PreExt     = 1'b0,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    localparam int unsigned   NumVc      = ori_pkg::num_vc(Cfg)
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Grants and credits
    input  logic                [NumVc-1:0] consume_i,        // a flit of VC v was granted
    output logic                [NumVc-1:0] credit_avail_o,   // a grant for VC v is allowed
    // New flit, Lookahead - 1 cycles after its grant
    input  logic                [NumVc-1:0] nxt_valid_i,      // one-hot0 VC
    input  flit_t                           nxt_flit_i,
    input  logic                [      1:0] nxt_pre_i = '0,   // PreExt: {pre_pl, pre_hdr}
    // Injection on the link register
    input  flit_t                           flit_flip_i,      // XOR on the entering flit
    output logic                [NumVc-1:0] enter_valid_o,    // VC of the entering flit
    input  ori_pkg::link_inj_t              link_inj_i,
    output logic                            link_inj_fire_o,
    // Link
    output link_fwd_t                       out_fwd_o,
    input  link_bwd_t                       out_bwd_i,
    // Sender events, counter events and clock-gate activity
    output ori_pkg::link_evt_t              evt_o,
    output ori_pkg::link_perf_t             perf_o,
    output logic                            busy_o,
    output logic                            wake_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and field positions (link document, "Link words")
  // ------------------------------------------------------------------------------------------
  localparam int unsigned RbDepth = ori_pkg::LinkReplayDepth;
  localparam int unsigned IdxW = $clog2(RbDepth);
  localparam int unsigned SeqW = ori_pkg::LinkSeqW;
  localparam int unsigned CredW = ori_pkg::link_cred_w(Cfg);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned FwdDataW = ori_pkg::link_fwd_data_w(Cfg);
  localparam int unsigned FwdCwW = ori_pkg::link_fwd_cw_w(Cfg);
  localparam int unsigned BwdDataW = ori_pkg::link_bwd_data_w(Cfg);
  localparam int unsigned BwdCwW = ori_pkg::link_bwd_cw_w(Cfg);
  localparam int unsigned Limit = ori_pkg::LinkRetryLimit;
  localparam int unsigned LimitW = $clog2(Limit + 1);
  localparam int unsigned MaxSeqW = ori_pkg::MaxLinkSeqW;
  localparam int unsigned InjW = ori_pkg::LinkInjMaskW;
  localparam logic [SeqW-1:0] RoomLevel = SeqW'(RbDepth - Lookahead);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(RetryOn, Cfg.link_retry)
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::flit_w(Cfg) + FwdCwW)
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == BwdCwW + NumVc)
  `ORI_ASSERT_INIT(LookaheadInRange, (Lookahead >= 1) && (Lookahead <= 2))
  `ORI_ASSERT_INIT(RbDepthPow2, (RbDepth >= 2) && ((RbDepth & (RbDepth - 1)) == 0))
  `ORI_ASSERT_INIT(SeqSpace, (1 << SeqW) >= 2 * RbDepth)
  `ORI_ASSERT_INIT(DepthFits, (Depth >= 1) && (Depth < (1 << CredW)))
  `ORI_ASSERT_INIT(FwdMaskFits, FwdCwW <= InjW)
  `ORI_ASSERT_INIT(FwdFields, FwdDataW == NumVc + SeqW + 3)

  // Marks of a flit: {pre_pl, pre_hdr}, the order of the control codeword.
  typedef struct packed {
    logic pl;
    logic hdr;
  } pre_t;

  typedef struct packed {
    flit_t            flit;
    logic [NumVc-1:0] vc;
    pre_t             pre;
  } entry_t;

  // ------------------------------------------------------------------------------------------
  // Pointers (sequence numbers): ack <= snd <= hi <= wr, modulo 2^SeqW, wr - ack <= RbDepth.
  // hi is one past the highest number ever sent: an entry below it is a replay.
  // ------------------------------------------------------------------------------------------
  logic [SeqW-1:0] ack_q;
  logic [SeqW-1:0] ack_d;
  logic [SeqW-1:0] snd_q;
  logic [SeqW-1:0] snd_d;
  logic [SeqW-1:0] hi_q;
  logic [SeqW-1:0] hi_d;
  logic [SeqW-1:0] wr_q;
  logic [SeqW-1:0] wr_d;
  logic            sgen_q;
  logic            sgen_d;
  logic [SeqW-1:0] level;
  logic            pend;
  logic            room;

  assign level = wr_q - ack_q;
  assign pend  = (snd_q != wr_q);
  assign room  = (level <= RoomLevel);

  // ------------------------------------------------------------------------------------------
  // Backward word check
  // ------------------------------------------------------------------------------------------
  logic [BwdCwW-1:0]            bwd_cw;
  logic [BwdCwW-1:0]            bwd_cw_calc;
  logic [ NumVc-1:0][CredW-1:0] b_cum;
  logic [  SeqW-1:0]            b_seq;
  logic                         b_nack;
  logic                         b_gen;
  logic                         chk_ok;
  logic                         seq_ok;
  logic                         bwd_good;
  logic                         replay_start;
  logic                         progress;

  assign bwd_cw = out_bwd_i.lnk;

  ori_secded_enc #(
      .DataW(BwdDataW)
  ) u_bwd_enc (
      .data_i(bwd_cw[BwdDataW-1:0]),
      .cw_o  (bwd_cw_calc)
  );

  always_comb begin : bwd_fields
    for (int unsigned v = 0; v < NumVc; v++) begin
      b_cum[v] = bwd_cw[v*CredW+:CredW];
    end
    b_seq  = bwd_cw[NumVc*CredW+:SeqW];
    b_nack = bwd_cw[NumVc*CredW+SeqW];
    b_gen  = bwd_cw[NumVc*CredW+SeqW+1];
  end

  // Only the recomputed check bits are compared; the data half is the input again.
  logic unused_bwd_calc;
  assign unused_bwd_calc = ^bwd_cw_calc[BwdDataW-1:0];

  // A good word has matching check bits and names a number that was sent (ack .. hi).
  assign chk_ok          = (bwd_cw_calc[BwdCwW-1:BwdDataW] == bwd_cw[BwdCwW-1:BwdDataW]);
  assign seq_ok          = ((b_seq - ack_q) <= (hi_q - ack_q));
  assign bwd_good        = chk_ok && seq_ok;
  assign replay_start    = bwd_good && b_nack && (b_gen != sgen_q);
  assign progress        = bwd_good && ((b_seq != ack_q) || (wr_q == ack_q));

  // ------------------------------------------------------------------------------------------
  // Detector beside the replay-buffer write (link document, "Errors that enter the link"): an
  // uncorrectable header or payload codeword in the flit as offered. Detection only: the
  // corrected outputs are not used (synthesis removes the correction).
  // ------------------------------------------------------------------------------------------
  pre_t nxt_pre;

  if (PreExt) begin : g_pre_ext
    assign nxt_pre = (nxt_valid_i != '0) ? pre_t'(nxt_pre_i) : '0;
  end else begin : g_pre_det
    ori_link_pre_det #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_pre_det (
        .flit_i   (nxt_flit_i),
        .valid_i  (nxt_valid_i != '0),
        .pre_hdr_o(nxt_pre.hdr),
        .pre_pl_o (nxt_pre.pl)
    );

    logic unused_pre_i;
    assign unused_pre_i = ^nxt_pre_i;
  end

  // ------------------------------------------------------------------------------------------
  // Replay buffer and link register source: a pending entry first, else the new flit.
  // ------------------------------------------------------------------------------------------
  entry_t [RbDepth-1:0] rb_q;
  entry_t               rb_front;
  logic   [   IdxW-1:0] snd_idx;
  logic   [   IdxW-1:0] wr_idx;
  logic                 new_any;
  logic                 enter_any;
  logic                 is_replay;
  flit_t                enter_flit;
  pre_t                 enter_pre;

  assign snd_idx  = snd_q[IdxW-1:0];
  assign wr_idx   = wr_q[IdxW-1:0];
  assign rb_front = rb_q[snd_idx];
  assign new_any  = (nxt_valid_i != '0);

  for (genvar e = 0; e < RbDepth; e++) begin : g_entry
    always_ff @(posedge clk_i) begin : entry_reg
      if (new_any && (wr_idx == IdxW'(e))) begin
        rb_q[e] <= '{flit: nxt_flit_i, vc: nxt_valid_i, pre: nxt_pre};
      end
    end
  end

  always_comb begin : enter_select
    if (pend) begin
      enter_valid_o = rb_front.vc;
      enter_flit    = rb_front.flit;
      enter_pre     = rb_front.pre;
    end else begin
      enter_valid_o = nxt_valid_i;
      enter_flit    = nxt_flit_i;
      enter_pre     = nxt_pre;
    end
  end

  assign enter_any = pend || new_any;
  assign is_replay = pend && (snd_q != hi_q);

  // ------------------------------------------------------------------------------------------
  // Pointer and generation update. A replay start overrides this cycle's send step; the word
  // entering the link register in that cycle still goes out, with the old generation.
  // ------------------------------------------------------------------------------------------
  always_comb begin : pointer_next
    wr_d   = wr_q + SeqW'(new_any);
    hi_d   = (enter_any && (snd_q == hi_q)) ? hi_q + 1'b1 : hi_q;
    ack_d  = bwd_good ? b_seq : ack_q;
    snd_d  = snd_q + SeqW'(enter_any);
    sgen_d = sgen_q;
    if (replay_start) begin
      snd_d  = b_seq;
      sgen_d = b_gen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pointer_reg
    if (!rst_ni) begin
      ack_q  <= '0;
      snd_q  <= '0;
      hi_q   <= '0;
      wr_q   <= '0;
      sgen_q <= 1'b0;
    end else begin
      ack_q  <= ack_d;
      snd_q  <= snd_d;
      hi_q   <= hi_d;
      wr_q   <= wr_d;
      sgen_q <= sgen_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Link register: control codeword {chk, pre_pl, pre_hdr, gen, seq, valid} (reset: the
  // all-zero codeword, an idle word with sequence 0) and the flit (datapath, loaded with a
  // flit). The code is linear, so the codeword is encoded in two halves and XORed: the marks,
  // the late inputs (from the detector), pass one XOR level after their constant columns into
  // the check bits; the other fields are register decodes encoded beside the detector.
  // ------------------------------------------------------------------------------------------
  logic  [FwdDataW-1:0] fwd_data_base;
  logic  [FwdDataW-1:0] fwd_data_pre;
  logic  [  FwdCwW-1:0] fwd_cw_base;
  logic  [  FwdCwW-1:0] fwd_cw_pre;
  logic  [  FwdCwW-1:0] fwd_cw;
  logic  [  FwdCwW-1:0] fwd_flip;
  logic  [  FwdCwW-1:0] ctl_q;
  flit_t                flit_q;
  logic                 rep_q;

  assign fwd_data_base = {2'b00, sgen_q, snd_q, enter_valid_o};
  assign fwd_data_pre  = {enter_pre, (FwdDataW - 2)'(0)};

  ori_secded_enc #(
      .DataW(FwdDataW)
  ) u_fwd_enc (
      .data_i(fwd_data_base),
      .cw_o  (fwd_cw_base)
  );

  ori_secded_enc #(
      .DataW(FwdDataW)
  ) u_pre_enc (
      .data_i(fwd_data_pre),
      .cw_o  (fwd_cw_pre)
  );

  assign fwd_cw          = fwd_cw_base ^ fwd_cw_pre;

  assign link_inj_fire_o = link_inj_i.fwd_arm && enter_any;
  assign fwd_flip        = link_inj_fire_o ? link_inj_i.fwd_mask[FwdCwW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctl_reg
    if (!rst_ni) begin
      ctl_q <= '0;
      rep_q <= 1'b0;
    end else begin
      ctl_q <= fwd_cw ^ fwd_flip;
      rep_q <= is_replay;
    end
  end

  always_ff @(posedge clk_i) begin : flit_reg
    if (enter_any) begin
      flit_q <= enter_flit ^ flit_flip_i;
    end
  end

  always_comb begin : link_out
    out_fwd_o       = '0;
    out_fwd_o.lnk   = ctl_q[FwdCwW-1:NumVc];
    out_fwd_o.flit  = flit_q;
    out_fwd_o.valid = ctl_q[NumVc-1:0];
  end

  // The backward half of the injection struct belongs to the receiver; mask bits beyond the
  // forward codeword are ignored. The backward credit field is not used with the link layer.
  logic unused_in;
  if (FwdCwW < InjW) begin : g_unused_mask
    assign unused_in = link_inj_i.bwd_arm ^ (^link_inj_i.bwd_mask) ^ (^out_bwd_i.credit) ^
        (^link_inj_i.fwd_mask[InjW-1:FwdCwW]);
  end else begin : g_full_mask
    assign unused_in = link_inj_i.bwd_arm ^ (^link_inj_i.bwd_mask) ^ (^out_bwd_i.credit);
  end

  // ------------------------------------------------------------------------------------------
  // Credits: the difference of the cumulative counts is added at the end of the cycle.
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0][ CredW-1:0] cum_q;
  logic [NumVc-1:0][ CredW-1:0] inc;
  logic [NumVc-1:0][CountW-1:0] count_q;
  logic [NumVc-1:0][CountW-1:0] count_d;

  always_comb begin : credit_next
    for (int unsigned v = 0; v < NumVc; v++) begin
      inc[v]            = bwd_good ? (b_cum[v] - cum_q[v]) : '0;
      count_d[v]        = count_q[v] - CountW'(consume_i[v]) + CountW'(inc[v]);
      credit_avail_o[v] = (count_q[v] != '0) && room;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : credit_reg
    if (!rst_ni) begin
      cum_q <= '0;
      for (int unsigned v = 0; v < NumVc; v++) begin
        count_q[v] <= CountW'(Depth);
      end
    end else begin
      if (bwd_good) cum_q <= b_cum;
      count_q <= count_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Replays without progress, bad backward words in a row, link failure
  // ------------------------------------------------------------------------------------------
  logic [LimitW-1:0] rcnt_q;
  logic [LimitW-1:0] rcnt_d;
  logic [LimitW-1:0] bcnt_q;
  logic [LimitW-1:0] bcnt_d;
  logic              failed_q;
  logic              fail_now;

  always_comb begin : fail_next
    rcnt_d = rcnt_q;
    if (replay_start) begin
      rcnt_d = (rcnt_q == LimitW'(Limit)) ? rcnt_q : rcnt_q + 1'b1;
    end else if (progress) begin
      rcnt_d = '0;
    end
    bcnt_d = '0;
    if (!bwd_good) begin
      bcnt_d = (bcnt_q == LimitW'(Limit)) ? bcnt_q : bcnt_q + 1'b1;
    end
    fail_now = !failed_q && ((rcnt_d == LimitW'(Limit)) || (bcnt_d == LimitW'(Limit)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fail_reg
    if (!rst_ni) begin
      rcnt_q   <= '0;
      bcnt_q   <= '0;
      failed_q <= 1'b0;
    end else begin
      rcnt_q   <= rcnt_d;
      bcnt_q   <= bcnt_d;
      failed_q <= failed_q || fail_now;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Events and counters
  // ------------------------------------------------------------------------------------------
  always_comb begin : event_out
    evt_o         = '0;
    evt_o.kind    = ori_pkg::LinkErrNone;
    evt_o.exp_seq = MaxSeqW'(ack_q);
    evt_o.rcv_seq = MaxSeqW'(b_seq);
    if (fail_now) begin
      evt_o.kind = ori_pkg::LinkErrFail;
    end else if (!bwd_good) begin
      evt_o.kind = ori_pkg::LinkErrBwd;
    end
  end

  always_comb begin : perf_out
    perf_o        = '0;
    perf_o.retry  = replay_start;
    perf_o.replay = rep_q;
    perf_o.failed = failed_q;
  end

  // ------------------------------------------------------------------------------------------
  // Clock-gate activity. wake_o compares the backward word on the link with the last good
  // word, kept in registers (cum_q, ack_q and the nack, generation and check bits below): a
  // word that differs carries credits, an acknowledgement or a NACK to act on, or is bad (a
  // word with bad check bits always differs from a good one, whichever field was hit), so a
  // link stuck on bad words keeps its sender clocked and bcnt counts to the failure limit. It
  // is an arrival term of the clock gate (a short path: register outputs of the neighbour
  // against local registers), so a change that arrives while the clock is off opens the edge
  // that ends its cycle. busy_o adds the state that needs the clock: entries held or a flit
  // offered.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BwdChkW = BwdCwW - BwdDataW;

  logic               lg_nack_q;
  logic               lg_gen_q;
  logic [BwdChkW-1:0] lg_chk_q;
  logic [ BwdCwW-1:0] last_good;

  // The reset values are those of the receiver's backward register (the all-zero codeword).
  always_ff @(posedge clk_i or negedge rst_ni) begin : last_good_reg
    if (!rst_ni) begin
      lg_nack_q <= 1'b0;
      lg_gen_q  <= 1'b0;
      lg_chk_q  <= '0;
    end else if (bwd_good) begin
      lg_nack_q <= b_nack;
      lg_gen_q  <= b_gen;
      lg_chk_q  <= bwd_cw[BwdCwW-1:BwdDataW];
    end
  end

  assign last_good = {lg_chk_q, lg_gen_q, lg_nack_q, ack_q, cum_q};
  assign wake_o    = (bwd_cw != last_good);
  assign busy_o    = (level != '0) || new_any || wake_o;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(ConsumeOnehot, consume_i, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(NxtOnehot, nxt_valid_i, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(EnterOnehot, enter_valid_o, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(BwdKnown, out_bwd_i.lnk, clk_i, rst_ni)
  `ORI_ASSERT(ConsumeWithCredit, (consume_i & ~credit_avail_o) == '0, clk_i, rst_ni)
  if (Lookahead == 1) begin : g_follow_now
    `ORI_ASSERT(NxtFollowsConsume, nxt_valid_i == consume_i, clk_i, rst_ni)
  end else begin : g_follow_next
    // A reset copy of the grants (checks only, removed by synthesis) rather than $past, which
    // would compare with an unsampled value at the first edge of a clock gated since reset.
`ifndef SYNTHESIS
    logic [NumVc-1:0] consume_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : consume_reg
      if (!rst_ni) begin
        consume_q <= '0;
      end else begin
        consume_q <= consume_i;
      end
    end

    `ORI_ASSERT(NxtFollowsConsume, nxt_valid_i == consume_q, clk_i, rst_ni)
`endif
  end
  `ORI_ASSERT(NoRbOverflow, new_any |-> (level < SeqW'(RbDepth)), clk_i, rst_ni)
  `ORI_ASSERT(LevelInRange, level <= SeqW'(RbDepth), clk_i, rst_ni)
  `ORI_ASSERT(SndInWindow, (snd_q - ack_q) <= (hi_q - ack_q), clk_i, rst_ni)
  `ORI_ASSERT(HiInWindow, (hi_q - ack_q) <= level, clk_i, rst_ni)
  `ORI_ASSERT(ReplayOnlyPending, is_replay |-> pend, clk_i, rst_ni)
  `ORI_ASSERT(FireWithWord, link_inj_fire_o |-> (enter_valid_o != '0), clk_i, rst_ni)
  // Marks go only with a flit, and every sending of a flit carries the detector's verdict on
  // the flit as it was offered (the entry holds both unchanged).
  `ORI_ASSERT(PreOnlyWithFlit, (enter_pre != '0) |-> (enter_valid_o != '0), clk_i, rst_ni)
`ifndef SYNTHESIS
  pre_t enter_pre_chk;

  ori_link_pre_det #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_pre_det_chk (
      .flit_i   (enter_flit),
      .valid_i  (enter_any),
      .pre_hdr_o(enter_pre_chk.hdr),
      .pre_pl_o (enter_pre_chk.pl)
  );

  `ORI_ASSERT(PreMatchesFlit, enter_any |-> (enter_pre == enter_pre_chk), clk_i, rst_ni)
`endif
  `ORI_ASSERT(FailedSticky, failed_q |=> failed_q, clk_i, rst_ni)
  `ORI_ASSERT(FailOnce, fail_now |-> !failed_q, clk_i, rst_ni)
  // Every backward word that returns credits, acknowledges flits or is bad raises wake_o.
  `ORI_ASSERT(WakeCoversBwd, (!bwd_good || (inc != '0) || (b_seq != ack_q)) |-> wake_o, clk_i,
              rst_ni)
  for (genvar v = 0; v < NumVc; v++) begin : g_credit_assert
    `ORI_ASSERT(CountInRange, count_q[v] <= CountW'(Depth), clk_i, rst_ni)
    // Credit conservation: the receiver never returns more than the flits it was sent, so
    // the returned credits fit the credits that are out.
    `ORI_ASSERT(ReturnOnlyOut, (32'(count_q[v]) + 32'(inc[v])) <= Depth, clk_i, rst_ni)
  end

endmodule
