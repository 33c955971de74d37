// ori_link_rx: arrival check of one input link, shared by every router input port and by the
// NI ejection port. The header codeword {hdr_chk, hdr} is checked and corrected (SECDED); per
// VC an arrival state machine (ExpectHead, InPacket, Drain) decides for each arriving flit:
//   - accept, with the corrected header codeword (acc_valid_o, acc_flit_o);
//   - accept as a rebuilt poisoned tail {head 0, tail 1, poison 1, vc, dst, src} from the
//     VC's arrival header registers, re-encoded, when a header fails in the middle of a packet;
//   - discard (disc_o): the receiver returns the flit's credit.
// With CheckDst set (NI ejection) a good head flit whose dst is not node_i (the position's
// router index, a strap) is discarded with its packet (ErrRoute). The payload is passed as received; its check is the receiver's.
// Timing: all outputs are combinational from in_fwd_i and the state registers; the state and
// the arrival header registers update at the end of the arrival cycle. acc_clean_o is set for
// an accepted flit whose header arrived with zero syndrome and was not rebuilt: only such a
// flit may bypass the buffer or take part in allocation in its arrival cycle.
// Handshake: none (the sender's credit guarantees space): accepted or discarded on arrival.
// The header's vc (the class) must be the class of the physical VC the one-hot valid names.
// Link layer (Cfg.link_retry, link document, "Receiver"): hdr_bad_o (uncorrectable header or
// a vc field that disagrees with the valid bit, on the word as received) and hdr_poison_o (the
// corrected poison bit) go to the link receiver, and only a flit it accepts (lnk_acc_i) enters
// the state machine (with an uncorrectable header too, when the sender marked it); a rejected flit
// is neither accepted nor discarded here and raises no event. Without the link layer
// lnk_acc_i is ignored.
`include "ori_assert.svh"

module ori_link_rx #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  bit            CheckDst   = 1'b0,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    localparam int unsigned   NumVc      = ori_pkg::num_vc(Cfg)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Router index of this position (strap; read only with CheckDst)
    input  logic              [ori_pkg::MaxNodeW-1:0] node_i,
    // Arriving link word: flit and one-hot0 VC valid
    input  link_fwd_t                                 in_fwd_i,
    // Link layer: header verdict out, the receiver's acceptance in (late)
    output logic                                      hdr_bad_o,
    output logic                                      hdr_poison_o,  // corrected poison bit
    input  logic                                      lnk_acc_i,
    // Accepted flit: header corrected or rebuilt, payload as received
    output logic              [            NumVc-1:0] acc_valid_o,
    output flit_t                                     acc_flit_o,
    output logic                                      acc_clean_o,
    // Discarded flit: its credit is returned
    output logic              [            NumVc-1:0] disc_o,
    // Header-side error event of this cycle
    output ori_pkg::err_evt_t                         hdr_err_o
);

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned VcW = ori_pkg::vc_id_w(Cfg);
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned HdrW = ori_pkg::hdr_w(Cfg);
  localparam int unsigned HdrChkW = ori_pkg::hdr_chk_w(Cfg);
  localparam int unsigned HdrCwW = HdrChkW + HdrW;
  localparam int unsigned EvtVcW = $bits(hdr_err_o.vc);

  // Arrival state of one VC.
  typedef enum logic [1:0] {
    ArrExpectHead = 2'd0,  // the next flit must be a head flit
    ArrInPacket   = 2'd1,  // a packet is arriving; its src and dst are held
    ArrDrain      = 2'd2   // discard up to and including the next tail
  } arr_state_e;

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(HdrTypeWidth, $bits(hdr_t) == HdrW)
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkTypeWidth, $bits(link_fwd_t) == ori_pkg::link_fwd_w(Cfg))
  `ORI_ASSERT_INIT(EvtVcFits, NumVc <= (1 << EvtVcW))
  `ORI_ASSERT_INIT(VcPerClassLegal, NumVc == ori_pkg::NumClasses * Cfg.vc_per_class)
  `ORI_ASSERT_INIT(EvtSyndFits, HdrChkW <= ori_pkg::MaxSyndW)
  `ORI_ASSERT_INIT(EvtNodeFits, NodeW <= ori_pkg::MaxNodeW)
  `ORI_ASSERT_INIT(VcFitsFn, NumVc <= ori_pkg::OnehotFnW)
  if (CheckDst) begin : g_node_assert
    `ORI_ASSERT(NodeInRange, 32'(node_i) < ori_pkg::num_routers(Cfg), clk_i, rst_ni)
    `ORI_ASSERT(NodeStable, $stable(node_i), clk_i, rst_ni)
  end else begin : g_node_unused
    logic unused_node;
    assign unused_node = ^node_i;
  end

  // ------------------------------------------------------------------------------------------
  // Header check on the bits as received
  // ------------------------------------------------------------------------------------------
  logic [  NumVc-1:0] raw_valid;
  logic [  NumVc-1:0] in_valid;
  logic [ HdrCwW-1:0] hdr_cw_in;
  logic [ HdrCwW-1:0] hdr_cw_corr;
  logic [   HdrW-1:0] hdr_data_corr;
  logic [HdrChkW-1:0] hdr_syndrome;
  logic               hdr_single;
  logic               hdr_double;
  hdr_t               hdr_corr;

  // raw_valid is the word as received (it names the VC the header must agree with);
  // in_valid is the valid of a flit that the link layer accepted, or raw_valid without it.
  assign raw_valid = in_fwd_i.valid;
  if (Cfg.link_retry) begin : g_lnk_gate
    assign in_valid = raw_valid & {NumVc{lnk_acc_i}};
  end else begin : g_no_lnk_gate
    assign in_valid = raw_valid;
    logic unused_lnk_acc;
    assign unused_lnk_acc = lnk_acc_i;
  end
  assign hdr_cw_in = {in_fwd_i.flit.hdr_chk, in_fwd_i.flit.hdr};

  ori_secded_dec #(
      .DataW(HdrW)
  ) u_hdr_dec (
      .cw_i      (hdr_cw_in),
      .cw_o      (hdr_cw_corr),
      .data_o    (hdr_data_corr),
      .syndrome_o(hdr_syndrome),
      .single_o  (hdr_single),
      .double_o  (hdr_double)
  );

  assign hdr_corr = hdr_t'(hdr_data_corr);

  // The link-layer field is the link receiver's (ori_link_receiver), checked beside this one.
  logic unused_lnk;
  assign unused_lnk   = ^in_fwd_i.lnk;

  // The poison bit plays no part in the arrival decision; it travels in the codeword. The link
  // receiver reads it: a bad payload of a poisoned flit is no reason for a NACK.
  assign hdr_poison_o = hdr_corr.poison;

  // VC index of the one-hot valid (for the events) and its class, the OR of each class's
  // valid bits; the header's vc field must agree with the class. With one VC per class the
  // two are the same.
  localparam int unsigned VcPerClass = Cfg.vc_per_class;
  localparam int unsigned NumClasses = ori_pkg::NumClasses;

  logic [    EvtVcW-1:0] vc_idx;
  logic [NumClasses-1:0] class_valid;
  logic [       VcW-1:0] class_idx;

  assign vc_idx = EvtVcW'(ori_pkg::onehot_to_idx(ori_pkg::OnehotFnW'(raw_valid)));

  always_comb begin : valid_class
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_valid[c] = |raw_valid[c*VcPerClass+:VcPerClass];
    end
  end

  assign class_idx = VcW'(ori_pkg::onehot_to_idx(ori_pkg::OnehotFnW'(class_valid)));

  // Classification shared by all VCs. A header is good when it is correctable and names the
  // VC it arrived on; a single-bit error is corrected first, so the corrected fields decide.
  logic hdr_vc_ok;
  logic hdr_good;
  logic dst_ok;

  assign hdr_vc_ok = (hdr_corr.vc == class_idx);
  assign hdr_good  = !hdr_double && hdr_vc_ok;
  assign dst_ok    = !CheckDst || (ori_pkg::MaxNodeW'(hdr_corr.dst) == node_i);
  assign hdr_bad_o = !hdr_good;

  // ------------------------------------------------------------------------------------------
  // Per-VC arrival state machine
  // ------------------------------------------------------------------------------------------
  arr_state_e [NumVc-1:0]            state_q;
  arr_state_e [NumVc-1:0]            state_d;
  logic       [NumVc-1:0][NodeW-1:0] arr_src_q;
  logic       [NumVc-1:0][NodeW-1:0] arr_dst_q;
  logic       [NumVc-1:0]            arr_load;  // accepted head: load the arrival registers
  logic       [NumVc-1:0]            acc_valid;
  logic       [NumVc-1:0]            rebuild;  // accepted as rebuilt poisoned tail
  logic       [NumVc-1:0]            disc;
  logic       [NumVc-1:0]            route_err;  // CheckDst: head for another node
  logic       [NumVc-1:0]            stray;  // good non-head flit where a head was expected

  // A bad header in ExpectHead or Drain starts (or continues) a drain. A good head stops a
  // drain: the packet that lost its head was a single flit. A good non-head flit outside a
  // packet is discarded; the drain ends with it when it is a tail.
  always_comb begin : arrival_fsm
    for (int unsigned v = 0; v < NumVc; v++) begin
      state_d[v]   = state_q[v];
      arr_load[v]  = 1'b0;
      acc_valid[v] = 1'b0;
      rebuild[v]   = 1'b0;
      disc[v]      = 1'b0;
      route_err[v] = 1'b0;
      stray[v]     = 1'b0;
      if (in_valid[v]) begin
        unique case (state_q[v])
          ArrInPacket: begin
            acc_valid[v] = 1'b1;
            if (!hdr_good) begin
              rebuild[v] = 1'b1;
              state_d[v] = ArrDrain;
            end else if (hdr_corr.tail) begin
              state_d[v] = ArrExpectHead;
            end
          end
          default: begin
            if (!hdr_good) begin
              disc[v]    = 1'b1;
              state_d[v] = ArrDrain;
            end else begin
              if (hdr_corr.head && dst_ok) begin
                acc_valid[v] = 1'b1;
                arr_load[v]  = 1'b1;
              end else begin
                disc[v]      = 1'b1;
                route_err[v] = hdr_corr.head;
                stray[v]     = !hdr_corr.head && (state_q[v] == ArrExpectHead);
              end
              if (hdr_corr.tail) begin
                state_d[v] = ArrExpectHead;
              end else if (acc_valid[v]) begin
                state_d[v] = ArrInPacket;
              end else begin
                state_d[v] = ArrDrain;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : arrival_state_reg
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NumVc; v++) begin
        state_q[v] <= ArrExpectHead;
      end
    end else begin
      state_q <= state_d;
    end
  end

  // Arrival header registers: datapath, loaded by an accepted head, read only in InPacket.
  for (genvar v = 0; v < NumVc; v++) begin : g_arr_hdr
    always_ff @(posedge clk_i) begin : arr_hdr_reg
      if (arr_load[v]) begin
        arr_src_q[v] <= hdr_corr.src;
        arr_dst_q[v] <= hdr_corr.dst;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rebuilt poisoned tail per VC, encoded from the arrival registers (off the arrival path)
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0][HdrCwW-1:0] rebuild_cw;

  for (genvar v = 0; v < NumVc; v++) begin : g_rebuild
    hdr_t rebuild_hdr;

    always_comb begin : rebuild_fields
      rebuild_hdr        = '0;
      rebuild_hdr.head   = 1'b0;
      rebuild_hdr.tail   = 1'b1;
      rebuild_hdr.poison = 1'b1;
      rebuild_hdr.vc     = VcW'(ori_pkg::vc_class(Cfg, v));
      rebuild_hdr.dst    = arr_dst_q[v];
      rebuild_hdr.src    = arr_src_q[v];
    end

    ori_secded_enc #(
        .DataW(HdrW)
    ) u_rebuild_enc (
        .data_i(rebuild_hdr),
        .cw_o  (rebuild_cw[v])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  // Rebuilt codeword and arrival registers of the arriving flit's VC, selected by the one-hot
  // link valid.
  typedef struct packed {
    logic [HdrCwW-1:0] cw;
    logic [NodeW-1:0]  src;
    logic [NodeW-1:0]  dst;
  } rebuild_t;

  logic                  rebuild_any;
  rebuild_t [ NumVc-1:0] rebuild_vc;
  rebuild_t              rebuild_sel;
  logic     [HdrCwW-1:0] rebuild_sel_cw;
  logic     [ NodeW-1:0] rebuild_sel_src;
  logic     [ NodeW-1:0] rebuild_sel_dst;

  always_comb begin : rebuild_fields_per_vc
    for (int unsigned v = 0; v < NumVc; v++) begin
      rebuild_vc[v] = '{cw: rebuild_cw[v], src: arr_src_q[v], dst: arr_dst_q[v]};
    end
  end

  ori_onehot_mux #(
      .NumIn (NumVc),
      .data_t(rebuild_t)
  ) u_rebuild_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (in_valid),
      .data_i(rebuild_vc),
      .data_o(rebuild_sel)
  );

  assign rebuild_any     = |rebuild;
  assign rebuild_sel_cw  = rebuild_sel.cw;
  assign rebuild_sel_src = rebuild_sel.src;
  assign rebuild_sel_dst = rebuild_sel.dst;

  always_comb begin : acc_flit_build
    acc_flit_o = in_fwd_i.flit;
    if (rebuild_any) begin
      {acc_flit_o.hdr_chk, acc_flit_o.hdr} = rebuild_sel_cw;
    end else begin
      {acc_flit_o.hdr_chk, acc_flit_o.hdr} = hdr_cw_corr;
    end
  end

  assign acc_valid_o = acc_valid;
  assign disc_o      = disc;
  assign acc_clean_o = (|acc_valid) && (hdr_syndrome == '0) && !rebuild_any;

  // One header-side event per cycle. An uncorrectable header outranks a VC mismatch (its vc
  // field is not trustworthy), both outrank the state machine's own events, and a corrected
  // single-bit error is reported only when nothing else happened to the flit.
  always_comb begin : hdr_event
    hdr_err_o          = '0;
    hdr_err_o.kind     = ori_pkg::ErrNone;
    hdr_err_o.vc       = EvtVcW'(vc_idx);
    hdr_err_o.syndrome = ori_pkg::MaxSyndW'(hdr_syndrome);
    if (rebuild_any) begin
      hdr_err_o.src = ori_pkg::MaxNodeW'(rebuild_sel_src);
      hdr_err_o.dst = ori_pkg::MaxNodeW'(rebuild_sel_dst);
    end else begin
      hdr_err_o.src = ori_pkg::MaxNodeW'(hdr_corr.src);
      hdr_err_o.dst = ori_pkg::MaxNodeW'(hdr_corr.dst);
    end
    if (|in_valid) begin
      if (hdr_double) begin
        hdr_err_o.kind = ori_pkg::ErrHdrUncorr;
      end else if (!hdr_vc_ok) begin
        hdr_err_o.kind = ori_pkg::ErrVcMismatch;
      end else if (|route_err) begin
        hdr_err_o.kind = ori_pkg::ErrRoute;
      end else if (|stray) begin
        hdr_err_o.kind = ori_pkg::ErrHdrUncorr;
      end else if (hdr_single) begin
        hdr_err_o.kind = ori_pkg::ErrHdrCorr;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_KNOWN(InValidKnown, in_valid, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(InValidOnehot, in_valid, clk_i, rst_ni)
  // With the link layer a damaged valid is the receiver's to reject; without it the sender's
  // register guarantees one-hot0.
  if (!Cfg.link_retry) begin : g_raw_valid_assert
    `ORI_ASSERT_ONEHOT0(RawValidOnehot, raw_valid, clk_i, rst_ni)
  end else begin : g_reject_assert
    // A flit the link layer rejects is neither accepted nor discarded: no buffer write, no
    // credit, no event, no arrival state change.
    `ORI_ASSERT(RejectUntouched,
                !lnk_acc_i |-> ((acc_valid_o == '0) && (disc_o == '0) && (state_d == state_q)),
                clk_i, rst_ni)
  end
  `ORI_ASSERT_ONEHOT0(AccValidOnehot, acc_valid_o, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(DiscOnehot, disc_o, clk_i, rst_ni)
  // Every arriving flit is either accepted or discarded, never both.
  `ORI_ASSERT(AccOrDisc, (acc_valid_o | disc_o) == in_valid, clk_i, rst_ni)
  `ORI_ASSERT(AccNotDisc, (acc_valid_o & disc_o) == '0, clk_i, rst_ni)
  // A rebuilt tail is never offered as clean.
  `ORI_ASSERT(RebuildNotClean, rebuild_any |-> !acc_clean_o, clk_i, rst_ni)
  `ORI_ASSERT(NoEventWithoutFlit, !(|in_valid) |-> (hdr_err_o.kind == ori_pkg::ErrNone), clk_i,
              rst_ni)
  for (genvar v = 0; v < NumVc; v++) begin : g_state_assert
    `ORI_ASSERT(StateLegal, state_q[v] inside {ArrExpectHead, ArrInPacket, ArrDrain}, clk_i, rst_ni)
  end

endmodule
