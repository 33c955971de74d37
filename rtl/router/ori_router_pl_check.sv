// ori_router_pl_check: stage-2 payload check of one input port's stage-1 register.
// The payload codeword {pl_chk, payload} is decoded (SECDED): a single-bit error is corrected
// in place, data or check bit (event ErrPlCorr); an uncorrectable payload is forwarded as
// received, and if the header's poison bit is clear it is set and the header re-encoded
// (event ErrPlUncorr); with poison already set an earlier port has logged it and no event is
// raised. The header codeword arrives correct (the link checker corrected or rebuilt it).
// Events carry the VC from the stage-1 register's one-hot VC, the payload syndrome and the
// header's src and dst, for one cycle, only while valid_i is set.
// Combinational, no state: it sits between the stage-1 register and the crossbar.
`include "ori_assert.svh"

module ori_router_pl_check #(
    parameter  ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t  = logic,
    parameter  type           flit_t = logic,
    localparam int unsigned   NumVc  = ori_pkg::num_vc(Cfg)
) (
    // Stage-1 register contents
    input  logic                          valid_i,
    input  logic              [NumVc-1:0] vc_i,     // one-hot while valid_i
    input  flit_t                         flit_i,
    // Checked flit, to the crossbar
    output flit_t                         flit_o,
    // Payload-side error event of this cycle
    output ori_pkg::err_evt_t             pl_err_o
);

  localparam int unsigned PlW = Cfg.flit_data_w;
  localparam int unsigned PlChkW = ori_pkg::pl_chk_w(Cfg);
  localparam int unsigned HdrW = ori_pkg::hdr_w(Cfg);
  localparam int unsigned HdrChkW = ori_pkg::hdr_chk_w(Cfg);
  localparam int unsigned EvtVcW = $bits(pl_err_o.vc);
  localparam int unsigned MaxSyndW = ori_pkg::MaxSyndW;
  localparam int unsigned MaxNodeW = ori_pkg::MaxNodeW;
  localparam int unsigned OnehotFnW = ori_pkg::OnehotFnW;

  `ORI_ASSERT_INIT(HdrTypeWidth, $bits(hdr_t) == HdrW)
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(EvtSyndFits, PlChkW <= MaxSyndW)
  `ORI_ASSERT_INIT(EvtVcFits, NumVc <= (1 << EvtVcW))
  `ORI_ASSERT_INIT(EvtNodeFits, ori_pkg::node_w(Cfg) <= MaxNodeW)
  `ORI_ASSERT_INIT(VcFitsFn, NumVc <= OnehotFnW)

  // ------------------------------------------------------------------------------------------
  // Payload decode and correction
  // ------------------------------------------------------------------------------------------
  logic [PlChkW+PlW-1:0] pl_cw_corr;
  logic [       PlW-1:0] unused_pl_data;
  logic [    PlChkW-1:0] pl_syndrome;
  logic                  pl_single;
  logic                  pl_double;

  ori_secded_dec #(
      .DataW(PlW)
  ) u_pl_dec (
      .cw_i      ({flit_i.pl_chk, flit_i.payload}),
      .cw_o      (pl_cw_corr),
      .data_o    (unused_pl_data),
      .syndrome_o(pl_syndrome),
      .single_o  (pl_single),
      .double_o  (pl_double)
  );

  // ------------------------------------------------------------------------------------------
  // Poison: set once, by the first port that finds the payload uncorrectable.
  // ------------------------------------------------------------------------------------------
  logic                    set_poison;
  hdr_t                    poison_hdr;
  logic [HdrChkW+HdrW-1:0] poison_cw;

  assign set_poison = pl_double && !flit_i.hdr.poison;

  always_comb begin : poison_fields
    poison_hdr        = flit_i.hdr;
    poison_hdr.poison = 1'b1;
  end

  ori_secded_enc #(
      .DataW(HdrW)
  ) u_hdr_enc (
      .data_i(poison_hdr),
      .cw_o  (poison_cw)
  );

  always_comb begin : flit_build
    flit_o                          = flit_i;
    {flit_o.pl_chk, flit_o.payload} = pl_cw_corr;
    if (set_poison) begin
      {flit_o.hdr_chk, flit_o.hdr} = poison_cw;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Event
  // ------------------------------------------------------------------------------------------
  // Built by ori_pkg::pl_event, shared with the NI ejection port; its ErrPlUncorr condition
  // (double error, poison clear) is set_poison.
  assign pl_err_o = ori_pkg::pl_event(
      valid_i,
      pl_single,
      pl_double,
      flit_i.hdr.poison,
      OnehotFnW'(vc_i),
      MaxSyndW'(pl_syndrome),
      MaxNodeW'(flit_i.hdr.src),
      MaxNodeW'(flit_i.hdr.dst)
  );

  // Combinational module: the one-hot VC is checked by the owner of the stage-1 register.

endmodule
