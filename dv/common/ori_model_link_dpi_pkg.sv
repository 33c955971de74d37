// ori_model_link_dpi_pkg: DPI-C imports of the reference model's link-with-retry part
// (dv/model/ori_model_link_dpi.cpp; C++ reference model document, "Link layer with retry").
// Build: list $(ORI_MODEL_DPI_SRCS) of dv/model/model.mk as sources. One call of
// ori_model_link_eval and then one of ori_model_link_commit per cycle and pair.
package ori_model_link_dpi_pkg;

  // Output fields of ori_model_link_out.
  localparam int LmCreditAvail = 0;
  localparam int LmFwdCtrl = 1;
  localparam int LmFwdId = 2;
  localparam int LmFwdFlipHdr = 3;
  localparam int LmFwdFlipPl0 = 4;
  localparam int LmTxKind = 7;
  localparam int LmTxExp = 8;
  localparam int LmTxRcv = 9;
  localparam int LmRetry = 10;
  localparam int LmReplay = 11;
  localparam int LmFailed = 12;
  localparam int LmAcc = 13;
  localparam int LmAccVc = 14;
  localparam int LmAccId = 15;
  localparam int LmRxKind = 16;
  localparam int LmRxExp = 17;
  localparam int LmRxRcv = 18;
  localparam int LmBwd = 19;
  localparam int LmCurrent = 23;
  localparam int LmBwdBad = 24;
  localparam int LmBwdWire = 25;
  localparam int LmCls = 26;  // receiver class of the arriving word (ori::LinkCls)
  localparam int LmFwdPreHdr = 27;  // marks of the link register's word
  localparam int LmFwdPrePl = 28;
  localparam int LmPoison = 29;  // poison bit of the corrected arriving header
  localparam int LmFwdPreMaskHdr = 30;  // damage of the link register's flit as offered
  localparam int LmFwdPreMaskPl0 = 31;  // + word 0 .. 2
  // Totals of ori_model_link_stat.
  localparam int LsRetries = 0;
  localparam int LsReplayed = 1;
  localparam int LsAccepted = 2;
  localparam int LsRxEvt = 3;  // + link_err_e kind 1..4
  localparam int LsTxEvt = 10;  // + link_err_e kind 5, 6
  localparam int LsCredits = 20;  // + VC
  localparam int LsOccupied = 23;
  localparam int LsExp = 24;
  localparam int LsFailed = 26;
  localparam int LsAccHdrPre = 27;  // accepted as header errors before the link (4b)
  localparam int LsAccPlPre = 28;  // accepted as payload errors before the link (4e)
  localparam int LsAccPlPoison = 29;  // accepted as payload link errors on poisoned flits (4d)
  localparam int LsMarkedSent = 30;  // marked flit words sent
  // Receiver classes (ori::LinkCls)
  localparam int ClsNone = 0;
  localparam int ClsHdrLink = 1;
  localparam int ClsHdrPre = 2;
  localparam int ClsPlLink = 3;
  localparam int ClsPlPoison = 4;
  localparam int ClsPlPre = 5;
  localparam int ClsGood = 6;

  // Handle of a new pair, -1 for bad arguments.
  import "DPI-C" function int ori_model_link_new(
    input int cfg,
    input int depth,
    input int cred_w,
    input int lookahead
  );
  import "DPI-C" function int ori_model_link_reset(input int h);
  // Outputs of the cycle with its wire flips (control, header, payload words, backward).
  import "DPI-C" function int ori_model_link_eval(
    input int h,
    input int fwd_mask,
    input int hdr_mask,
    input int pl0,
    input int pl1,
    input int pl2,
    input int bwd_mask
  );
  import "DPI-C" function int ori_model_link_out(
    input int h,
    input int field
  );
  // End of the cycle; {bwd_fire, fwd_fire, enter_valid[2:0]}, -2 when a rule was broken.
  import "DPI-C" function int ori_model_link_commit(
    input int h,
    input int consume,
    input int nxt_valid,
    input int nxt_id,
    input int nxt_hdr,
    input int flip_hdr,
    input int flip_pl0,
    input int flip_pl1,
    input int flip_pl2,
    input int fwd_arm,
    input int fwd_mask,
    input int bwd_arm,
    input int bwd_mask,
    input int leave,
    input int disc
  );
  // The damage (header, payload words 0 .. 2) of the flit offered in the next commit.
  import "DPI-C" function int ori_model_link_set_pre(
    input int h,
    input int hdr,
    input int pl0,
    input int pl1,
    input int pl2
  );
  import "DPI-C" function string ori_model_link_error(input int h);
  import "DPI-C" function int ori_model_link_stat(
    input int h,
    input int which
  );

endpackage
