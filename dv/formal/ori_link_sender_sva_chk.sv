// ori_link_sender_sva_chk: the properties of ori_link_sender, stated once from the link
// document (sections "Link words", "Sender", "Cumulative credits", "Replay depth", "Link
// failure", "Errors that enter the link") for the SymbiYosys harness ori_link_sender_fv
// (immediate form) and the link-pair
// bench (concurrent form), through the macros of ori_fv_prop.svh. A shadow of the sender is
// kept here from the ports alone, by the document's rules: the pointers ack, snd, hi, wr and
// the generation, a copy of the replay buffer, the credit counters and last good cumulative
// counts, rcnt, bcnt and the failed flag, and the link register it must load.
//   Environment (assumptions in the proof, assertions in simulation): GrantWithAvail (a grant
//   only with credit_avail_o, one-hot0); OfferFollowsGrant (nxt_valid_i is the grant of
//   Lookahead - 1 cycles before); CredibleCredits (a good backward word never returns more
//   credits than are out: the receiver returns one per flit); CredibleAck (a good backward
//   word acknowledges nothing the sender has not sent in its current attempt: seq - ack <=
//   snd - ack; the document's own check is only seq - ack <= hi - ack, so a word that passes
//   it by an undetected error, four or more flips, is outside these proofs).
//   Ports: AvailDecode (credit_avail_o = counter nonzero and wr - ack <= 4 - Lookahead);
//   WindowBound (wr - ack <= 4); PtrOrder (ack <= snd <= hi <= wr, modulo 8); LinkCtrl (the
//   link register's control codeword {lnk, valid}
//   is the one loaded by the rules: pending entry or backlog first, else the new flit, else an
//   idle word with seq = snd; gen = sgen; the marks pre_hdr and pre_pl; check bits of its data;
//   the forward injection mask on a word carrying a flit); MarkRule (the marks of the link
//   register's word are the detector's verdict offer_pre_i on its flit as offered, first
//   sending and replay alike, and zero on an idle word); PreDetRule (with PreRule: that
//   verdict is the header and payload codewords uncorrectable by the flit document's code;
//   without PreRule, in the sender proof, the detector's own proof link_pre_det.sby states
//   it); LinkFlit (a word with a flit carries the entry's or the offered flit, XOR
//   flit_flip_i of its loading cycle); EnterDecode; FireDecode; RetryDecode (a good
//   NACK word of a new generation); ReplayDecode (the link register holds an entry below hi);
//   EvtDecode (LinkErrFail in the cycle rcnt or bcnt reaches 8 the first time, else LinkErrBwd
//   for a bad word, with exp_seq = ack and rcv_seq = the word's seq); FailedDecode.
//   Lemmas on the sender's state (internal signals, named by the link document): AckLemma,
//   SndLemma, HiLemma, WrLemma, GenLemma, CountLemma, CumLemma, RcntLemma, BcntLemma and
//   EntryLemma (every entry in ack .. wr equals the copy, its marks the verdict taken when it
//   was offered),
//   so that the induction closes. HdrK and PlK: the flit's header and payload data widths
//   (flit = {header codeword, payload codeword}, each {check bits, data}), for PreDetRule.
`include "ori_fv_prop.svh"
`include "ori_link_code.svh"
`include "ori_assert.svh"

module ori_link_sender_sva_chk #(
    parameter  int unsigned NumVc     = 3,
    parameter  int unsigned SeqW      = 3,
    parameter  int unsigned CredW     = 3,
    parameter  int unsigned Depth     = 4,
    parameter  int unsigned Lookahead = 1,
    parameter  int unsigned FlitW     = 55,
    parameter  int unsigned HdrK      = 11,
    parameter  int unsigned PlK       = 32,
    parameter  int unsigned CtrlW     = 14,
    parameter  int unsigned BwdW      = 20,
    parameter  bit          PreRule   = 1'b1,
    localparam int unsigned RbDepth   = 4,
    localparam int unsigned Limit     = 8,
    localparam int unsigned CountW    = $clog2(Depth + 1)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    // Sender ports
    input logic                [  NumVc-1:0]             consume_i,
    input logic                [  NumVc-1:0]             credit_avail_i,
    input logic                [  NumVc-1:0]             nxt_valid_i,
    input logic                [  FlitW-1:0]             nxt_flit_i,
    input logic                [        1:0]             offer_pre_i,     // {pre_pl, pre_hdr}
    input logic                [  FlitW-1:0]             flit_flip_i,
    input logic                [  NumVc-1:0]             enter_valid_i,
    input logic                                          fwd_arm_i,
    input logic                [  CtrlW-1:0]             fwd_mask_i,
    input logic                                          fire_i,
    input logic                [  CtrlW-1:0]             fwd_ctrl_i,
    input logic                [  FlitW-1:0]             fwd_flit_i,
    input logic                [   BwdW-1:0]             bwd_i,
    input ori_pkg::link_evt_t                            evt_i,
    input ori_pkg::link_perf_t                           perf_i,
    // Sender state, for the lemmas
    input logic                [   SeqW-1:0]             ack_i,
    input logic                [   SeqW-1:0]             snd_i,
    input logic                [   SeqW-1:0]             hi_i,
    input logic                [   SeqW-1:0]             wr_i,
    input logic                                          sgen_i,
    input logic                [  NumVc-1:0][CountW-1:0] count_i,
    input logic                [  NumVc-1:0][ CredW-1:0] cum_i,
    input logic                [        3:0]             rcnt_i,
    input logic                [        3:0]             bcnt_i,
    input logic                [RbDepth-1:0][ FlitW-1:0] rb_flit_i,
    input logic                [RbDepth-1:0][ NumVc-1:0] rb_vc_i,
    input logic                [RbDepth-1:0][       1:0] rb_pre_i         // {pre_pl, pre_hdr}
);

  localparam int unsigned FwdK = NumVc + SeqW + 3;
  localparam int unsigned FwdR = ori_fv_chk_w(FwdK);
  localparam int unsigned BwdK = NumVc * CredW + SeqW + 2;
  localparam int unsigned BwdR = ori_fv_chk_w(BwdK);
  localparam int unsigned IdxW = $clog2(RbDepth);
  localparam int unsigned SeqLo = NumVc * CredW;

  `ORI_FV_COLS(fwd, FwdK, FwdR, FwdK)
  `ORI_FV_COLS(bwd, BwdK, BwdR, BwdK)

  // The verdict on the offered flit: offer_pre_i, the detector's; with PreRule it is checked
  // against the flit document's code here (PreDetRule of ori_link_pre_sva_chk). Without
  // PreRule (the sender proof) that rule is the separate proof of the detector unit, and
  // offer_pre_i must come from that unit on nxt_flit_i with nxt_valid_i != 0.
  if (PreRule) begin : g_pre_rule
    logic [1:0] spec;

    ori_link_pre_sva_chk #(
        .FlitW(FlitW),
        .HdrK (HdrK),
        .PlK  (PlK)
    ) u_pre_chk (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(nxt_valid_i != '0),
        .flit_i (nxt_flit_i),
        .pre_i  (offer_pre_i),
        .spec_o (spec)
    );

    logic unused_spec;
    assign unused_spec = ^spec;
  end
  // ------------------------------------------------------------------------------------------
  // Shadow state
  // ------------------------------------------------------------------------------------------
  logic               [   SeqW-1:0]            ack_q;
  logic               [   SeqW-1:0]            snd_q;
  logic               [   SeqW-1:0]            hi_q;
  logic               [   SeqW-1:0]            wr_q;
  logic                                        sgen_q;
  logic               [RbDepth-1:0][FlitW-1:0] sb_flit_q;
  logic               [RbDepth-1:0][NumVc-1:0] sb_vc_q;
  logic               [RbDepth-1:0][      1:0] sb_pre_q;  // verdict on the flit as offered
  logic               [  NumVc-1:0][ CountW:0] cnt_q;
  logic               [  NumVc-1:0][CredW-1:0] cumq_q;
  logic               [        3:0]            rcnt_q;
  logic               [        3:0]            bcnt_q;
  logic                                        failed_q;
  logic               [  CtrlW-1:0]            ctrl_q;
  logic               [  FlitW-1:0]            flit_q;
  logic               [        1:0]            mark_q;
  logic                                        mark_hit_q;  // the injection flipped a mark
  logic                                        rep_q;
  logic               [  NumVc-1:0]            consume_q;

  // ------------------------------------------------------------------------------------------
  // The cycle: backward word, link register source
  // ------------------------------------------------------------------------------------------
  logic               [   BwdR-1:0]            bwd_syn;
  logic               [  NumVc-1:0][CredW-1:0] b_cum;
  logic               [   SeqW-1:0]            b_seq;
  logic                                        b_nack;
  logic                                        b_gen;
  logic                                        good;
  logic                                        nack_start;
  logic                                        progress;
  logic                                        pend;
  logic               [   IdxW-1:0]            snd_idx;
  logic               [  NumVc-1:0]            exp_enter;
  logic               [  FlitW-1:0]            exp_enter_flit;
  logic                                        enter_any;
  logic                                        is_replay;
  logic               [        1:0]            exp_marks;
  logic               [   FwdK-1:0]            fwd_data;
  logic               [   FwdR-1:0]            fwd_chk;
  logic               [  CtrlW-1:0]            exp_ctrl_d;
  logic               [  NumVc-1:0][CredW-1:0] inc;
  logic               [        3:0]            rcnt_d;
  logic               [        3:0]            bcnt_d;
  logic                                        fail_now;
  ori_pkg::link_err_e                          exp_kind;
  logic                                        room;
  logic                                        credible;

  always_comb begin : cycle
    bwd_syn = bwd_i[BwdK+:BwdR];
    for (int unsigned i = 0; i < BwdK; i++) if (bwd_i[i]) bwd_syn ^= bwd_col[i];
    for (int unsigned v = 0; v < NumVc; v++) b_cum[v] = bwd_i[v*CredW+:CredW];
    b_seq          = bwd_i[SeqLo+:SeqW];
    b_nack         = bwd_i[SeqLo+SeqW];
    b_gen          = bwd_i[SeqLo+SeqW+1];
    good           = (bwd_syn == '0) && (SeqW'(b_seq - ack_q) <= SeqW'(hi_q - ack_q));
    nack_start     = good && b_nack && (b_gen != sgen_q);
    progress       = good && ((b_seq != ack_q) || (wr_q == ack_q));
    pend           = (snd_q != wr_q);
    snd_idx        = snd_q[IdxW-1:0];
    exp_enter      = pend ? sb_vc_q[snd_idx] : nxt_valid_i;
    exp_enter_flit = pend ? sb_flit_q[snd_idx] : nxt_flit_i;
    enter_any      = pend || (nxt_valid_i != '0);
    is_replay      = pend && (snd_q != hi_q);
    exp_marks      = pend ? sb_pre_q[snd_idx] : ((nxt_valid_i != '0) ? offer_pre_i : 2'b00);
    fwd_data       = {exp_marks, sgen_q, snd_q, exp_enter};
    fwd_chk        = '0;
    for (int unsigned i = 0; i < FwdK; i++) if (fwd_data[i]) fwd_chk ^= fwd_col[i];
    exp_ctrl_d = {fwd_chk, fwd_data} ^ ((fwd_arm_i && enter_any) ? fwd_mask_i : '0);
    credible   = 1'b1;
    for (int unsigned v = 0; v < NumVc; v++) begin
      inc[v] = good ? CredW'(b_cum[v] - cumq_q[v]) : '0;
      if ((cnt_q[v] - (CountW + 1)'(consume_i[v]) + (CountW + 1)'(inc[v])) >
          (CountW + 1)'(Depth)) begin
        credible = 1'b0;
      end
    end
    if (nack_start) rcnt_d = (rcnt_q == 4'(Limit)) ? rcnt_q : rcnt_q + 1'b1;
    else if (progress) rcnt_d = '0;
    else rcnt_d = rcnt_q;
    bcnt_d = good ? '0 : ((bcnt_q == 4'(Limit)) ? bcnt_q : bcnt_q + 1'b1);
    fail_now = !failed_q && ((rcnt_d == 4'(Limit)) || (bcnt_d == 4'(Limit)));
    exp_kind = fail_now ? ori_pkg::LinkErrFail : (!good ? ori_pkg::LinkErrBwd :
                                                   ori_pkg::LinkErrNone);
    room = (SeqW'(wr_q - ack_q) <= SeqW'(RbDepth - Lookahead));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : shadow_reg
    if (!rst_ni) begin
      ack_q      <= '0;
      snd_q      <= '0;
      hi_q       <= '0;
      wr_q       <= '0;
      sgen_q     <= 1'b0;
      cumq_q     <= '0;
      rcnt_q     <= '0;
      bcnt_q     <= '0;
      failed_q   <= 1'b0;
      ctrl_q     <= '0;
      mark_q     <= '0;
      mark_hit_q <= 1'b0;
      rep_q      <= 1'b0;
      consume_q  <= '0;
      for (int unsigned v = 0; v < NumVc; v++) cnt_q[v] <= (CountW + 1)'(Depth);
    end else begin
      wr_q   <= wr_q + SeqW'(nxt_valid_i != '0);
      hi_q   <= (enter_any && (snd_q == hi_q)) ? hi_q + 1'b1 : hi_q;
      ack_q  <= good ? b_seq : ack_q;
      snd_q  <= nack_start ? b_seq : snd_q + SeqW'(enter_any);
      sgen_q <= nack_start ? b_gen : sgen_q;
      if (good) cumq_q <= b_cum;
      for (int unsigned v = 0; v < NumVc; v++) begin
        cnt_q[v] <= cnt_q[v] - (CountW + 1)'(consume_i[v]) + (CountW + 1)'(inc[v]);
      end
      rcnt_q     <= rcnt_d;
      bcnt_q     <= bcnt_d;
      failed_q   <= failed_q || fail_now;
      ctrl_q     <= exp_ctrl_d;
      mark_q     <= exp_marks;
      mark_hit_q <= fwd_arm_i && enter_any && (fwd_mask_i[FwdK-1-:2] != '0);
      rep_q      <= is_replay;
      consume_q  <= consume_i;
    end
  end

  // Datapath copies: the replay buffer's and the flit of the link register.
  always_ff @(posedge clk_i) begin : shadow_data
    if (nxt_valid_i != '0) begin
      sb_flit_q[wr_q[IdxW-1:0]] <= nxt_flit_i;
      sb_vc_q[wr_q[IdxW-1:0]]   <= nxt_valid_i;
      sb_pre_q[wr_q[IdxW-1:0]]  <= offer_pre_i;
    end
    if (enter_any) flit_q <= exp_enter_flit ^ flit_flip_i;
  end

  // Entries in ack .. wr of the copy and of the sender agree.
  logic entries_ok;
  always_comb begin : entry_check
    entries_ok = 1'b1;
    for (int unsigned i = 0; i < RbDepth; i++) begin
      if (SeqW'(SeqW'(i) - ack_q) % RbDepth < SeqW'(wr_q - ack_q) ||
          (SeqW'(wr_q - ack_q) == SeqW'(RbDepth))) begin
        if (rb_flit_i[i] != sb_flit_q[i] || rb_vc_i[i] != sb_vc_q[i] ||
            rb_pre_i[i] != sb_pre_q[i]) begin
          entries_ok = 1'b0;
        end
      end
    end
  end

  logic [NumVc-1:0] exp_avail;
  logic             cnt_ok;
  logic             cum_ok;
  always_comb begin : decode_check
    cnt_ok = 1'b1;
    cum_ok = 1'b1;
    for (int unsigned v = 0; v < NumVc; v++) begin
      exp_avail[v] = (cnt_q[v] != '0) && room;
      if ((CountW + 1)'(count_i[v]) != cnt_q[v]) cnt_ok = 1'b0;
      if (cum_i[v] != cumq_q[v]) cum_ok = 1'b0;
    end
  end

  logic evt_ok;
  assign evt_ok = (evt_i.kind == exp_kind) && ((exp_kind == ori_pkg::LinkErrNone) ||
      ((evt_i.exp_seq == ori_pkg::MaxLinkSeqW'(ack_q)) &&
       (evt_i.rcv_seq == ori_pkg::MaxLinkSeqW'(b_seq))));

  // Environment
  `ORI_FV_ASSUME(GrantWithAvail, clk_i, rst_ni,
                 ((consume_i & ~credit_avail_i) == '0) && ((consume_i & (consume_i - 1'b1)) == '0))
  if (Lookahead == 1) begin : g_offer_now
    `ORI_FV_ASSUME(OfferFollowsGrant, clk_i, rst_ni, nxt_valid_i == consume_i)
  end else begin : g_offer_next
    `ORI_FV_ASSUME(OfferFollowsGrant, clk_i, rst_ni, nxt_valid_i == consume_q)
  end
  `ORI_FV_ASSUME(CredibleCredits, clk_i, rst_ni, credible)
  `ORI_FV_ASSUME(CredibleAck, clk_i, rst_ni,
                 !good || (SeqW'(b_seq - ack_q) <= SeqW'(snd_q - ack_q)))
  // Ports
  `ORI_FV_ASSERT(AvailDecode, clk_i, rst_ni, credit_avail_i == exp_avail)
  `ORI_FV_ASSERT(WindowBound, clk_i, rst_ni, SeqW'(wr_q - ack_q) <= SeqW'(RbDepth))
  `ORI_FV_ASSERT(
      PtrOrder, clk_i, rst_ni,
      (SeqW'(snd_q - ack_q) <= SeqW'(hi_q - ack_q)) && (SeqW'(hi_q - ack_q) <= SeqW'(wr_q - ack_q)))
  `ORI_FV_ASSERT(LinkCtrl, clk_i, rst_ni, fwd_ctrl_i == ctrl_q)
  `ORI_FV_ASSERT(LinkFlit, clk_i, rst_ni, ctrl_q[NumVc-1:0] == '0 || fwd_flit_i == flit_q)
  `ORI_FV_ASSERT(MarkRule, clk_i, rst_ni, mark_hit_q || fwd_ctrl_i[FwdK-1-:2] == mark_q)
  `ORI_FV_ASSERT(EnterDecode, clk_i, rst_ni, enter_valid_i == exp_enter)
  `ORI_FV_ASSERT(FireDecode, clk_i, rst_ni, fire_i == (fwd_arm_i && enter_any))
  `ORI_FV_ASSERT(RetryDecode, clk_i, rst_ni, perf_i.retry == nack_start)
  `ORI_FV_ASSERT(ReplayDecode, clk_i, rst_ni, perf_i.replay == rep_q)
  `ORI_FV_ASSERT(EvtDecode, clk_i, rst_ni, evt_ok)
  `ORI_FV_ASSERT(FailedDecode, clk_i, rst_ni, perf_i.failed == failed_q)
  // Lemmas
  `ORI_FV_ASSERT(AckLemma, clk_i, rst_ni, ack_i == ack_q)
  `ORI_FV_ASSERT(SndLemma, clk_i, rst_ni, snd_i == snd_q)
  `ORI_FV_ASSERT(HiLemma, clk_i, rst_ni, hi_i == hi_q)
  `ORI_FV_ASSERT(WrLemma, clk_i, rst_ni, wr_i == wr_q)
  `ORI_FV_ASSERT(GenLemma, clk_i, rst_ni, sgen_i == sgen_q)
  `ORI_FV_ASSERT(CountLemma, clk_i, rst_ni, cnt_ok)
  `ORI_FV_ASSERT(CumLemma, clk_i, rst_ni, cum_ok)
  `ORI_FV_ASSERT(RcntLemma, clk_i, rst_ni, rcnt_i == rcnt_q)
  `ORI_FV_ASSERT(BcntLemma, clk_i, rst_ni, bcnt_i == bcnt_q)
  `ORI_FV_ASSERT(EntryLemma, clk_i, rst_ni, entries_ok)

endmodule
