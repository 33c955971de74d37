// ori_link_receiver_sva_chk: the properties of ori_link_receiver, stated once from the link
// document (sections "Link words", "Receiver", "Cumulative credits", "Errors that enter the
// link") on the module's ports,
// for the SymbiYosys harness ori_link_receiver_fv (immediate form) and the simulation bench
// dv/tests/formal_sva_link_receiver (concurrent form), through the macros of ori_fv_prop.svh.
// The receiver's state (exp, drop, rgen, cum) is read from its backward register, which the
// document loads with that state at the end of every cycle; a property that reads the
// register of cycle t holds when no backward injection was armed in t - 1 (clean), and one
// that compares two cycles when none was armed in t - 2 either (clean2):
//   BwdCode     clean: the backward word's check bits are the code of its data;
//   ExpStep     clean2: seq = previous seq + acc_o (modulo the sequence space);
//   CumStep     clean2: cum[v] = previous cum[v] + leave_i[v] + disc_i[v] (modulo 2^CredW);
//   GenToggle   clean2: gen toggles exactly when the previous cycle issued a NACK (LinkErrSeq,
//               LinkErrHdr, LinkErrPl, or LinkErrCtrl while not dropping);
//   NackNext    clean2: nack = NACK issued, or nack held without an accepted flit and without
//               a current in-sequence idle word;
//   AccRule     clean: acc_o exactly for a current, in-sequence flit with a good control
//               codeword (one-hot valid, no mark on an idle word) that is neither a header link
//               error (hdr_bad_i without pre_hdr) nor a payload link error of a flit not
//               poisoned (payload uncorrectable, header good, no pre_pl, hdr_poison_i low);
//   EvtKind     clean: the event kind of the classification table, in its order (LinkErrPl
//               also for the accepted payload link error of a poisoned flit);
//   MarkedHdrAcc  clean: a current in-sequence flit with hdr_bad_i and pre_hdr is accepted
//               with no event (case 4b), whatever its payload;
//   MarkedPlAcc   clean: one with a good header, an uncorrectable payload and pre_pl is
//               accepted with no event (case 4e), whatever its poison bit;
//   PoisonPlAcc   clean: one with a good header, poison, an uncorrectable payload and no
//               pre_pl is accepted with LinkErrPl (case 4d);
//   LinkErrNack   clean: a header link error or a payload link error of a flit not poisoned
//               is not accepted and reported (LinkErrHdr, LinkErrPl);
//   MarkedNoNack  clean2: after a cycle with a marked or poisoned flit accepted, the
//               generation has not toggled and nack is clear (no NACK for it);
//   MarkIdleCtrl  clean: an idle word with a mark is a control error (LinkErrCtrl);
//   EvtSeq      clean, with an event: exp_seq = exp, rcv_seq = the received seq (0 for
//               LinkErrCtrl);
//   FireRule    link_inj_fire_o = link_inj_i.bwd_arm.
// accepted_o and nacks_o (simulation) count accepted flits and NACKs seen by the checker,
// marked_o accepted flits of cases 4b, 4d and 4e.
`include "ori_fv_prop.svh"
`include "ori_link_code.svh"
`include "ori_assert.svh"

module ori_link_receiver_sva_chk #(
    parameter int unsigned NumVc = 3,
    parameter int unsigned SeqW  = 3,
    parameter int unsigned CredW = 3,
    parameter int unsigned PlK   = 32,  // payload data bits
    parameter int unsigned FlitW = 55,  // payload codeword in the low bits
    parameter int unsigned CtrlW = 14,  // forward control codeword {lnk, valid}
    parameter int unsigned BwdW  = 20
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Receiver ports
    input  logic               [CtrlW-1:0] fwd_ctrl_i,
    input  logic               [FlitW-1:0] fwd_flit_i,
    input  logic                           hdr_bad_i,
    input  logic                           hdr_poison_i,
    input  logic                           acc_i,
    input  logic               [NumVc-1:0] leave_i,
    input  logic               [NumVc-1:0] disc_i,
    input  logic               [ BwdW-1:0] bwd_i,
    input  logic                           bwd_arm_i,
    input  logic                           bwd_fire_i,
    input  ori_pkg::link_evt_t             evt_i,
    // Statistics
    output int unsigned                    accepted_o,
    output int unsigned                    nacks_o,
    output int unsigned                    marked_o
);

  localparam int unsigned FwdK = NumVc + SeqW + 3;
  localparam int unsigned FwdR = ori_fv_chk_w(FwdK);
  localparam int unsigned BwdK = NumVc * CredW + SeqW + 2;
  localparam int unsigned BwdR = ori_fv_chk_w(BwdK);
  localparam int unsigned PlR = ori_fv_chk_w(PlK);
  localparam int unsigned PlCwW = PlK + PlR;
  localparam int unsigned SeqLo = NumVc * CredW;

  `ORI_ASSERT_INIT(CtrlWidth, CtrlW == FwdK + FwdR)
  `ORI_ASSERT_INIT(BwdWidth, BwdW == BwdK + BwdR)

  // ------------------------------------------------------------------------------------------
  // Codes
  // ------------------------------------------------------------------------------------------
  `ORI_FV_COLS(fwd, FwdK, FwdR, FwdK)
  `ORI_FV_COLS(bwd, BwdK, BwdR, BwdK)
  `ORI_FV_COLS(pl, PlK, PlR, PlCwW)

  logic [FwdR-1:0] fwd_syn;
  logic [BwdR-1:0] bwd_syn;
  logic [ PlR-1:0] pl_syn;
  logic            pl_col_hit;
  always_comb begin : codes
    fwd_syn = fwd_ctrl_i[FwdK+:FwdR];
    for (int unsigned i = 0; i < FwdK; i++) begin
      if (fwd_ctrl_i[i]) fwd_syn ^= fwd_col[i];
    end
    bwd_syn = bwd_i[BwdK+:BwdR];
    for (int unsigned i = 0; i < BwdK; i++) begin
      if (bwd_i[i]) bwd_syn ^= bwd_col[i];
    end
    pl_syn = '0;
    for (int unsigned i = 0; i < PlCwW; i++) begin
      if (fwd_flit_i[i]) pl_syn ^= pl_col[i];
    end
    pl_col_hit = 1'b0;
    for (int unsigned i = 0; i < PlCwW; i++) begin
      if (pl_syn == pl_col[i]) pl_col_hit = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fields and classification of the cycle
  // ------------------------------------------------------------------------------------------
  logic               [NumVc-1:0] valid;
  logic               [ SeqW-1:0] seq_in;
  logic                           gen_in;
  logic                           pre_hdr;
  logic                           pre_pl;
  logic                           flit_in;
  logic                           hdr_link;
  logic                           pl_link;
  logic                           pl_nack;
  logic                           marked_acc;
  logic               [ SeqW-1:0] exp;
  logic                           drop;
  logic                           rgen;
  logic                           ctrl_good;
  logic                           current;
  logic                           in_seq;
  logic                           pl_bad;
  logic                           exp_acc;
  logic                           idle_ok;
  logic                           nack_issued;
  ori_pkg::link_err_e             exp_kind;

  assign valid = fwd_ctrl_i[NumVc-1:0];
  assign seq_in = fwd_ctrl_i[NumVc+:SeqW];
  assign gen_in = fwd_ctrl_i[NumVc+SeqW];
  assign pre_hdr = fwd_ctrl_i[NumVc+SeqW+1];
  assign pre_pl = fwd_ctrl_i[NumVc+SeqW+2];
  assign exp = bwd_i[SeqLo+:SeqW];
  assign drop = bwd_i[SeqLo+SeqW];
  assign rgen = bwd_i[SeqLo+SeqW+1];
  assign ctrl_good = (fwd_syn == '0) && ((valid & (valid - 1'b1)) == '0) &&
      !((valid == '0) && (pre_hdr || pre_pl));
  assign current = !(drop && (gen_in != rgen));
  assign in_seq = (seq_in == exp);
  assign pl_bad = (pl_syn != '0) && !pl_col_hit;
  assign flit_in = ctrl_good && current && in_seq && (valid != '0);
  // Classification of a current in-sequence flit (cases 4a .. 4f of the link document).
  assign hdr_link = hdr_bad_i && !pre_hdr;
  assign pl_link = !hdr_bad_i && pl_bad && !pre_pl;
  assign pl_nack = pl_link && !hdr_poison_i;
  assign exp_acc = flit_in && !hdr_link && !pl_nack;
  assign marked_acc = flit_in && ((hdr_bad_i && pre_hdr) || (!hdr_bad_i && pl_bad && !pl_nack));
  assign idle_ok = ctrl_good && current && in_seq && (valid == '0);

  always_comb begin : classify
    exp_kind = ori_pkg::LinkErrNone;
    if (!ctrl_good) exp_kind = ori_pkg::LinkErrCtrl;
    else if (!current) exp_kind = ori_pkg::LinkErrNone;
    else if (!in_seq) exp_kind = ori_pkg::LinkErrSeq;
    else if (valid == '0) exp_kind = ori_pkg::LinkErrNone;
    else if (hdr_link) exp_kind = ori_pkg::LinkErrHdr;
    else if (pl_link) exp_kind = ori_pkg::LinkErrPl;
  end

  // LinkErrPl of a poisoned flit (case 4d) is an accepted flit: no NACK.
  assign nack_issued = (exp_kind == ori_pkg::LinkErrSeq) || (exp_kind == ori_pkg::LinkErrHdr) ||
      (exp_kind == ori_pkg::LinkErrPl && pl_nack) || (exp_kind == ori_pkg::LinkErrCtrl && !drop);

  // ------------------------------------------------------------------------------------------
  // The previous cycle (reset values: the receiver's reset state, backward word zero)
  // ------------------------------------------------------------------------------------------
  logic [ BwdW-1:0] bwd_q;
  logic             acc_q;
  logic [NumVc-1:0] leave_q;
  logic [NumVc-1:0] disc_q;
  logic             arm_q;
  logic             arm_q2;
  logic             nack_issued_q;
  logic             idle_ok_q;
  logic             marked_acc_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : prev_reg
    if (!rst_ni) begin
      bwd_q         <= '0;
      acc_q         <= 1'b0;
      leave_q       <= '0;
      disc_q        <= '0;
      arm_q         <= 1'b0;
      arm_q2        <= 1'b0;
      nack_issued_q <= 1'b0;
      idle_ok_q     <= 1'b0;
      marked_acc_q  <= 1'b0;
    end else begin
      bwd_q         <= bwd_i;
      acc_q         <= acc_i;
      leave_q       <= leave_i;
      disc_q        <= disc_i;
      arm_q         <= bwd_arm_i;
      arm_q2        <= arm_q;
      nack_issued_q <= nack_issued && !arm_q;
      idle_ok_q     <= idle_ok && !arm_q;
      marked_acc_q  <= marked_acc && !arm_q;
    end
  end

  logic clean;
  logic clean2;
  assign clean  = !arm_q;
  assign clean2 = !arm_q && !arm_q2;

  logic cum_ok;
  always_comb begin : cum_check
    cum_ok = 1'b1;
    for (int unsigned v = 0; v < NumVc; v++) begin
      if (bwd_i[v*CredW+:CredW] != CredW'(bwd_q[v*CredW+:CredW] + CredW'(leave_q[v]) +
                                          CredW'(disc_q[v]))) begin
        cum_ok = 1'b0;
      end
    end
  end

  logic evt_seq_ok;
  assign evt_seq_ok = (exp_kind == ori_pkg::LinkErrNone) ||
      ((evt_i.exp_seq == ori_pkg::MaxLinkSeqW'(exp)) &&
       (evt_i.rcv_seq == ((exp_kind == ori_pkg::LinkErrCtrl) ? '0 :
                          ori_pkg::MaxLinkSeqW'(seq_in))));

  `ORI_FV_ASSERT(BwdCode, clk_i, rst_ni, !clean || bwd_syn == '0)
  `ORI_FV_ASSERT(ExpStep, clk_i, rst_ni, !clean2 || exp == SeqW'(bwd_q[SeqLo+:SeqW] + SeqW'(acc_q)))
  `ORI_FV_ASSERT(CumStep, clk_i, rst_ni, !clean2 || cum_ok)
  `ORI_FV_ASSERT(GenToggle, clk_i, rst_ni,
                 !clean2 || ((rgen != bwd_q[SeqLo+SeqW+1]) == nack_issued_q))
  `ORI_FV_ASSERT(
      NackNext, clk_i, rst_ni,
      !clean2 || (drop == (nack_issued_q || (bwd_q[SeqLo+SeqW] && !acc_q && !idle_ok_q))))
  `ORI_FV_ASSERT(AccRule, clk_i, rst_ni, !clean || acc_i == exp_acc)
  `ORI_FV_ASSERT(EvtKind, clk_i, rst_ni, !clean || evt_i.kind == exp_kind)
  `ORI_FV_ASSERT(EvtSeq, clk_i, rst_ni, !clean || evt_seq_ok)
  `ORI_FV_ASSERT(FireRule, clk_i, rst_ni, bwd_fire_i == bwd_arm_i)
  // Errors that enter the link: the marked and poisoned cases are accepted without a NACK,
  // link errors are still rejected and NACKed. Case terms of the properties below:
  logic               marked_pl_case;  // payload fails, header clean, payload mark
  logic               poison_pl_case;  // payload fails, header clean, no mark, header poisoned
  logic               link_err_case;  // a header or payload link error (NACKed)
  ori_pkg::link_err_e link_err_kind;  // the event kind of that link error
  logic               mark_idle_case;  // an idle control word that carries a mark
  assign marked_pl_case = flit_in && !hdr_bad_i && pl_bad && pre_pl;
  assign poison_pl_case = flit_in && !hdr_bad_i && pl_bad && !pre_pl && hdr_poison_i;
  assign link_err_case  = flit_in && (hdr_link || pl_nack);
  assign link_err_kind  = hdr_link ? ori_pkg::LinkErrHdr : ori_pkg::LinkErrPl;
  assign mark_idle_case = (fwd_syn == '0) && (valid == '0) && (pre_hdr || pre_pl);
  `ORI_FV_ASSERT(
      MarkedHdrAcc, clk_i, rst_ni,
      !clean || !(flit_in && hdr_bad_i && pre_hdr) || (acc_i && evt_i.kind == ori_pkg::LinkErrNone))
  `ORI_FV_ASSERT(MarkedPlAcc, clk_i, rst_ni,
                 !clean || !marked_pl_case || (acc_i && evt_i.kind == ori_pkg::LinkErrNone))
  `ORI_FV_ASSERT(PoisonPlAcc, clk_i, rst_ni,
                 !clean || !poison_pl_case || (acc_i && evt_i.kind == ori_pkg::LinkErrPl))
  `ORI_FV_ASSERT(LinkErrNack, clk_i, rst_ni,
                 !clean || !link_err_case || (!acc_i && (evt_i.kind == link_err_kind)))
  `ORI_FV_ASSERT(MarkedNoNack, clk_i, rst_ni,
                 !clean2 || !marked_acc_q || (rgen == bwd_q[SeqLo+SeqW+1] && !drop))
  `ORI_FV_ASSERT(MarkIdleCtrl, clk_i, rst_ni,
                 !clean || !mark_idle_case || (!acc_i && evt_i.kind == ori_pkg::LinkErrCtrl))

`ifndef FORMAL
  // Totals over the whole run, across resets (simulation only).
  initial begin
    accepted_o = 0;
    nacks_o    = 0;
    marked_o   = 0;
  end
  always @(posedge clk_i) begin : stats
    if (rst_ni === 1'b1) begin
      if (acc_i) accepted_o <= accepted_o + 1;
      if (clean && nack_issued) nacks_o <= nacks_o + 1;
      if (clean && marked_acc && acc_i) marked_o <= marked_o + 1;
    end
  end
`else
  assign accepted_o = 0;
  assign nacks_o    = 0;
  assign marked_o   = 0;
`endif

endmodule
