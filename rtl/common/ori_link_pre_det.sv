// ori_link_pre_det: detector of the link layer's sender for errors that enter the link (link
// document, "Errors that enter the link"). pre_hdr_o: the header codeword {hdr_chk, hdr} of
// flit_i is uncorrectable; pre_pl_o: its payload codeword {pl_chk, payload} is uncorrectable.
// Both are zero while valid_i is clear (no flit offered). Detection only: the decoders'
// corrected outputs and syndromes are left unused, so synthesis keeps the syndrome XOR trees
// and the column compares of the uncorrectable flag.
// Combinational, no clock and no state. Depth: the payload decoder's XOR tree, its column
// compare and the flag (about 11 levels on the (72,64) code), one AND.
`include "ori_assert.svh"

module ori_link_pre_det #(
    parameter ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter type           flit_t = logic
) (
    input  flit_t flit_i,
    input  logic  valid_i,
    output logic  pre_hdr_o,
    output logic  pre_pl_o
);

  localparam int unsigned HdrW = ori_pkg::hdr_w(Cfg);
  localparam int unsigned HdrCwW = ori_pkg::hdr_chk_w(Cfg) + HdrW;
  localparam int unsigned DataW = Cfg.flit_data_w;
  localparam int unsigned PlCwW = ori_pkg::pl_chk_w(Cfg) + DataW;

  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(HdrCwWidth, $bits({flit_i.hdr_chk, flit_i.hdr}) == HdrCwW)
  `ORI_ASSERT_INIT(PlCwWidth, $bits({flit_i.pl_chk, flit_i.payload}) == PlCwW)

  logic [     HdrCwW-1:0] hdr_cw_corr;
  logic [       HdrW-1:0] hdr_data;
  logic [HdrCwW-HdrW-1:0] hdr_syndrome;
  logic                   hdr_single;
  logic                   hdr_double;

  ori_secded_dec #(
      .DataW(HdrW)
  ) u_hdr_dec (
      .cw_i      ({flit_i.hdr_chk, flit_i.hdr}),
      .cw_o      (hdr_cw_corr),
      .data_o    (hdr_data),
      .syndrome_o(hdr_syndrome),
      .single_o  (hdr_single),
      .double_o  (hdr_double)
  );

  logic [      PlCwW-1:0] pl_cw_corr;
  logic [      DataW-1:0] pl_data;
  logic [PlCwW-DataW-1:0] pl_syndrome;
  logic                   pl_single;
  logic                   pl_double;

  ori_secded_dec #(
      .DataW(DataW)
  ) u_pl_dec (
      .cw_i      ({flit_i.pl_chk, flit_i.payload}),
      .cw_o      (pl_cw_corr),
      .data_o    (pl_data),
      .syndrome_o(pl_syndrome),
      .single_o  (pl_single),
      .double_o  (pl_double)
  );

  assign pre_hdr_o = valid_i && hdr_double;
  assign pre_pl_o  = valid_i && pl_double;

  // Detection only: correction, syndromes and the single-bit flags are not needed here.
  logic unused_dec;
  assign unused_dec = (^hdr_cw_corr) ^ (^hdr_data) ^ (^hdr_syndrome) ^ hdr_single ^
      (^pl_cw_corr) ^ (^pl_data) ^ (^pl_syndrome) ^ pl_single;

endmodule
