// ori_link_receiver: receiving end of the link layer with retry (link document, "Receiver").
// Checks the forward control codeword {lnk, valid} of the arriving word, compares its sequence
// number with the expected one and detects an uncorrectable payload (SECDED, detection only);
// with hdr_bad_i from the header check beside it, it accepts a flit (acc_o) or rejects it and
// returns a NACK, then drops every word of the old replay generation until the sender serves it
// (go-back-N). An uncorrectable codeword that the sender marked (pre_hdr, pre_pl: it was in the
// flit before the link) and an uncorrectable payload of a poisoned flit (hdr_poison_i) are
// accepted for the error path of the unit, not NACKed (link document, "Errors that enter the
// link"). Credits falling due (leave_i, disc_i) are added to per-VC cumulative counts.
// Backward word in_bwd_o.lnk = {chk, gen, nack, seq = expected, cum}: a register, loaded in
// every cycle with the state after this cycle's decision, on the link in the next cycle.
// Timing: acc_o and evt_o are combinational in the arrival cycle; acc_o is meant to gate
// buffer write enables and grant use late, never route computation.
// Injection: while link_inj_i.bwd_arm, bwd_mask flips bits at the backward register input and
// link_inj_fire_o is set (combinational from the arm).
// Clock gate: wake_o, the forward lnk field on the link differs from the one of the previous
// clocked cycle (a compare of the link wires with a register, for the gate enable's arrival
// term); busy_o, wake_o or dropping or a credit due.
`include "ori_assert.svh"

module ori_link_receiver #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   Depth      = 6,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    localparam int unsigned   NumVc      = ori_pkg::num_vc(Cfg)
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Arriving link word and the verdict on it
    input  link_fwd_t                      in_fwd_i,
    input  logic                           hdr_bad_i,        // header uncorrectable or wrong VC
    input  logic                           hdr_poison_i,     // corrected header's poison bit
    output logic                           acc_o,            // the arriving flit is accepted
    // Credits falling due in this cycle, per VC
    input  logic               [NumVc-1:0] leave_i,          // a flit left the buffer
    input  logic               [NumVc-1:0] disc_i,           // an accepted flit was discarded
    // Backward word (register)
    output link_bwd_t                      in_bwd_o,
    // Injection on the backward word
    input  ori_pkg::link_inj_t             link_inj_i,
    output logic                           link_inj_fire_o,
    // Receiver events and clock-gate activity
    output ori_pkg::link_evt_t             evt_o,
    output logic                           busy_o,
    output logic                           wake_o
);

  // ------------------------------------------------------------------------------------------
  // Widths and field positions (link document, "Link words")
  // ------------------------------------------------------------------------------------------
  localparam int unsigned SeqW = ori_pkg::LinkSeqW;
  localparam int unsigned CredW = ori_pkg::link_cred_w(Cfg);
  localparam int unsigned FwdDataW = ori_pkg::link_fwd_data_w(Cfg);
  localparam int unsigned FwdCwW = ori_pkg::link_fwd_cw_w(Cfg);
  localparam int unsigned LnkW = FwdCwW - NumVc;
  localparam int unsigned BwdDataW = ori_pkg::link_bwd_data_w(Cfg);
  localparam int unsigned BwdCwW = ori_pkg::link_bwd_cw_w(Cfg);
  localparam int unsigned DataW = Cfg.flit_data_w;
  localparam int unsigned PlCwW = ori_pkg::pl_chk_w(Cfg) + DataW;
  localparam int unsigned MaxSeqW = ori_pkg::MaxLinkSeqW;
  localparam int unsigned InjW = ori_pkg::LinkInjMaskW;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(RetryOn, Cfg.link_retry)
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::flit_w(Cfg) + FwdCwW)
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == BwdCwW + NumVc)
  `ORI_ASSERT_INIT(DepthFits, Depth < (1 << CredW))
  `ORI_ASSERT_INIT(BwdMaskFits, BwdCwW <= InjW)
  `ORI_ASSERT_INIT(FwdFields, FwdDataW == NumVc + SeqW + 3)

  // ------------------------------------------------------------------------------------------
  // Forward control check: recompute the check bits of {pre_pl, pre_hdr, gen, seq, valid}
  // ------------------------------------------------------------------------------------------
  logic [FwdCwW-1:0] fwd_cw;
  logic [FwdCwW-1:0] fwd_cw_calc;
  logic [ NumVc-1:0] in_valid;
  logic [  SeqW-1:0] in_seq;
  logic              in_gen;
  logic              in_pre_hdr;
  logic              in_pre_pl;
  logic              ctrl_bad;
  logic              valid_multi;
  logic              pre_idle;

  assign fwd_cw     = {in_fwd_i.lnk, in_fwd_i.valid};
  assign in_valid   = fwd_cw[NumVc-1:0];
  assign in_seq     = fwd_cw[NumVc+:SeqW];
  assign in_gen     = fwd_cw[NumVc+SeqW];
  assign in_pre_hdr = fwd_cw[NumVc+SeqW+1];
  assign in_pre_pl  = fwd_cw[NumVc+SeqW+2];

  ori_secded_enc #(
      .DataW(FwdDataW)
  ) u_fwd_enc (
      .data_i(fwd_cw[FwdDataW-1:0]),
      .cw_o  (fwd_cw_calc)
  );

  // Only the recomputed check bits are compared; the data half is the input again.
  logic unused_fwd_calc;
  assign unused_fwd_calc = ^fwd_cw_calc[FwdDataW-1:0];

  // An idle word with a mark set is a word the sender never sends.
  assign valid_multi = (in_valid & (in_valid - NumVc'(1))) != '0;
  assign pre_idle = (in_valid == '0) && (in_pre_hdr || in_pre_pl);
  assign ctrl_bad = (fwd_cw_calc[FwdCwW-1:FwdDataW] != fwd_cw[FwdCwW-1:FwdDataW]) || valid_multi ||
      pre_idle;

  // ------------------------------------------------------------------------------------------
  // Payload check, detection only: the correction of an accepted flit stays with the unit.
  // ------------------------------------------------------------------------------------------
  logic [      PlCwW-1:0] pl_cw_corr;
  logic [      DataW-1:0] pl_data;
  logic [PlCwW-DataW-1:0] pl_syndrome;
  logic                   pl_single;
  logic                   pl_bad;

  ori_secded_dec #(
      .DataW(DataW)
  ) u_pl_dec (
      .cw_i      ({in_fwd_i.flit.pl_chk, in_fwd_i.flit.payload}),
      .cw_o      (pl_cw_corr),
      .data_o    (pl_data),
      .syndrome_o(pl_syndrome),
      .single_o  (pl_single),
      .double_o  (pl_bad)
  );

  logic unused_pl;
  assign unused_pl = (^pl_cw_corr) ^ (^pl_data) ^ (^pl_syndrome) ^ pl_single;

  // ------------------------------------------------------------------------------------------
  // Classification and state (link document, "Receiver", table of actions)
  // ------------------------------------------------------------------------------------------
  logic [SeqW-1:0] exp_q;
  logic [SeqW-1:0] exp_d;
  logic            drop_q;
  logic            drop_d;
  logic            rgen_q;
  logic            rgen_d;
  logic            is_flit;
  logic            current;
  logic            in_order;
  logic            good;
  logic            nack_new;
  logic            leave_drop;
  logic            hdr_link;  // case 4a: header damaged on the link
  logic            pl_link;  // cases 4c, 4d: payload damaged on the link
  logic            pl_nack;  // case 4c: payload damaged on the link, flit not poisoned

  // Classification of a flit on its codewords (link document, "Receiver", step 4): a mark
  // says the codeword was already uncorrectable when the flit entered the link; the payload
  // is not examined behind a marked bad header, and poison is trusted only behind a header
  // that is not bad.
  assign hdr_link = hdr_bad_i && !in_pre_hdr;
  assign pl_link  = !hdr_bad_i && pl_bad && !in_pre_pl;
  assign pl_nack  = pl_link && !hdr_poison_i;

  assign is_flit  = in_valid != '0;
  assign current  = !ctrl_bad && (!drop_q || (in_gen == rgen_q));
  assign in_order = (in_seq == exp_q);
  assign good     = current && is_flit && in_order && !hdr_link && !pl_nack;

  // A new NACK: a control failure outside a drop, or a current word that shows a loss or a
  // damaged flit. Under a drop a control failure waits for the next current word.
  always_comb begin : nack_decide
    nack_new   = 1'b0;
    leave_drop = 1'b0;
    if (ctrl_bad) begin
      nack_new = !drop_q;
    end else if (current) begin
      if (!in_order) begin
        nack_new = 1'b1;
      end else if (is_flit && (hdr_link || pl_nack)) begin
        nack_new = 1'b1;
      end else begin
        leave_drop = drop_q;
      end
    end
  end

  always_comb begin : state_next
    exp_d  = exp_q + SeqW'(good);
    drop_d = drop_q;
    rgen_d = rgen_q;
    if (nack_new) begin
      drop_d = 1'b1;
      rgen_d = !rgen_q;
    end else if (leave_drop) begin
      drop_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      exp_q  <= '0;
      drop_q <= 1'b0;
      rgen_q <= 1'b0;
    end else begin
      exp_q  <= exp_d;
      drop_q <= drop_d;
      rgen_q <= rgen_d;
    end
  end

  assign acc_o = good;

  // ------------------------------------------------------------------------------------------
  // Events, one per cycle, in the priority of the action table
  // ------------------------------------------------------------------------------------------
  always_comb begin : event_out
    evt_o         = '0;
    evt_o.kind    = ori_pkg::LinkErrNone;
    evt_o.exp_seq = MaxSeqW'(exp_q);
    evt_o.rcv_seq = ctrl_bad ? '0 : MaxSeqW'(in_seq);
    if (ctrl_bad) begin
      evt_o.kind = ori_pkg::LinkErrCtrl;
    end else if (current && !in_order) begin
      evt_o.kind = ori_pkg::LinkErrSeq;
    end else if (current && is_flit && hdr_link) begin
      evt_o.kind = ori_pkg::LinkErrHdr;
    end else if (current && is_flit && pl_link) begin
      evt_o.kind = ori_pkg::LinkErrPl;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Cumulative credit counts: up to two credits of a VC fall due in a cycle.
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0][CredW-1:0] cum_q;
  logic [NumVc-1:0][CredW-1:0] cum_d;

  always_comb begin : cum_next
    for (int unsigned v = 0; v < NumVc; v++) begin
      cum_d[v] = cum_q[v] + CredW'(leave_i[v]) + CredW'(disc_i[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cum_reg
    if (!rst_ni) begin
      cum_q <= '0;
    end else begin
      cum_q <= cum_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Backward register: {chk, gen, nack, seq, cum} of the state after this cycle. The
  // all-zero word is a codeword (the code is linear), so the reset value is a valid word.
  // ------------------------------------------------------------------------------------------
  logic [BwdDataW-1:0] bwd_data;
  logic [  BwdCwW-1:0] bwd_cw;
  logic [  BwdCwW-1:0] bwd_flip;
  logic [  BwdCwW-1:0] bwd_q;

  assign bwd_data = {rgen_d, drop_d, exp_d, cum_d};

  ori_secded_enc #(
      .DataW(BwdDataW)
  ) u_bwd_enc (
      .data_i(bwd_data),
      .cw_o  (bwd_cw)
  );

  assign link_inj_fire_o = link_inj_i.bwd_arm;
  assign bwd_flip        = link_inj_i.bwd_arm ? link_inj_i.bwd_mask[BwdCwW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin : bwd_reg
    if (!rst_ni) begin
      bwd_q <= '0;
    end else begin
      bwd_q <= bwd_cw ^ bwd_flip;
    end
  end

  always_comb begin : bwd_out
    in_bwd_o     = '0;
    in_bwd_o.lnk = bwd_q;
  end

  // The forward half of the injection struct belongs to the sender; mask bits beyond the
  // backward codeword are ignored.
  logic unused_inj;
  if (BwdCwW < InjW) begin : g_unused_mask
    assign unused_inj = link_inj_i.fwd_arm ^ (^link_inj_i.fwd_mask) ^
        (^link_inj_i.bwd_mask[InjW-1:BwdCwW]);
  end else begin : g_full_mask
    assign unused_inj = link_inj_i.fwd_arm ^ (^link_inj_i.fwd_mask);
  end

  // ------------------------------------------------------------------------------------------
  // Clock-gate activity: the lnk field of the previous clocked cycle, so a changed control word
  // that arrives while the clock is off wakes it (a corrupted word may carry no valid bit to do
  // so; a word with a valid bit wakes the gate through the valid wires as well).
  // ------------------------------------------------------------------------------------------
  logic [LnkW-1:0] lnk_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : lnk_prev_reg
    if (!rst_ni) begin
      lnk_prev_q <= '0;
    end else begin
      lnk_prev_q <= in_fwd_i.lnk;
    end
  end

  assign wake_o = (in_fwd_i.lnk != lnk_prev_q);
  assign busy_o = drop_q || (|leave_i) || (|disc_i) || wake_o;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_KNOWN(LnkKnown, in_fwd_i.lnk, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ValidKnown, in_fwd_i.valid, clk_i, rst_ni)
  `ORI_ASSERT(AccOnlyFlit, acc_o |-> (in_valid != '0), clk_i, rst_ni)
  `ORI_ASSERT(AccInOrder, acc_o |-> ((in_seq == exp_q) && !ctrl_bad), clk_i, rst_ni)
  `ORI_ASSERT(AccNotWithNack, !(acc_o && nack_new), clk_i, rst_ni)
  `ORI_ASSERT(AccLeavesDrop, acc_o |=> !drop_q, clk_i, rst_ni)
  `ORI_ASSERT(NackEntersDrop, nack_new |=> drop_q, clk_i, rst_ni)
  `ORI_ASSERT(NackToggles, nack_new |=> (rgen_q != $past(rgen_q)), clk_i, rst_ni)
  `ORI_ASSERT(NackHasEvent, nack_new |-> (evt_o.kind != ori_pkg::LinkErrNone), clk_i, rst_ni)
  `ORI_ASSERT(ExpStepsByAcc, (exp_d != exp_q) == acc_o, clk_i, rst_ni)
  // A word of the old generation under a drop changes nothing.
  `ORI_ASSERT(StaleNoChange,
              (drop_q && !ctrl_bad && (in_gen != rgen_q)) |-> (!acc_o && !nack_new && !leave_drop),
              clk_i, rst_ni)
  `ORI_ASSERT(AccOnlyOneVc, acc_o |-> $onehot(in_valid), clk_i, rst_ni)
  // Errors that enter the link: a marked bad codeword and a bad payload of a poisoned flit are
  // accepted and never NACKed; only a header or payload damaged on the link is NACKed.
  logic flit_cur;  // a current flit in sequence (classification step 4)
  logic pl_pre_ok;  // a bad payload that is no reason for a NACK

  assign flit_cur  = current && is_flit && in_order;
  assign pl_pre_ok = !hdr_bad_i && pl_bad && (in_pre_pl || hdr_poison_i);

  `ORI_ASSERT(PreHdrAccepted, (flit_cur && hdr_bad_i && in_pre_hdr) |-> (acc_o && !nack_new),
              clk_i, rst_ni)
  `ORI_ASSERT(PrePlAccepted, (flit_cur && pl_pre_ok) |-> (acc_o && !nack_new), clk_i, rst_ni)
  `ORI_ASSERT(FlitNackOnlyLink,
              (nack_new && !ctrl_bad && in_order && is_flit) |-> (hdr_link || pl_nack), clk_i,
              rst_ni)
  // A link event with an accepted flit is only a payload damaged on the link of a poisoned flit.
  logic acc_evt;
  logic poison_pl_evt;

  assign acc_evt       = acc_o && (evt_o.kind != ori_pkg::LinkErrNone);
  assign poison_pl_evt = pl_link && hdr_poison_i && (evt_o.kind == ori_pkg::LinkErrPl);

  `ORI_ASSERT(AccEventOnlyPoisonPl, acc_evt |-> poison_pl_evt, clk_i, rst_ni)

endmodule
