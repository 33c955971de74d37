// ori_link_pre_sva_chk: the detector rule of the link document ("Errors that enter the link"),
// stated once for the SymbiYosys harness ori_link_pre_det_fv (immediate form) and the
// link-pair bench (concurrent form, through ori_link_sender_sva_chk), with the macros of
// ori_fv_prop.svh. PreDetRule: the verdict pre_i = {pre_pl, pre_hdr} on an offered flit is
// {payload codeword uncorrectable, header codeword uncorrectable} by the flit document's code
// ("SECDED code": a nonzero syndrome that is no column), and zero while no flit is offered.
// spec_o gives that verdict to the instantiating checker. HdrK and PlK: the header and payload
// data widths (flit = {header codeword, payload codeword}, each {check bits, data}).
`include "ori_fv_prop.svh"
`include "ori_link_code.svh"
`include "ori_assert.svh"

module ori_link_pre_sva_chk #(
    parameter int unsigned FlitW = 55,
    parameter int unsigned HdrK  = 11,
    parameter int unsigned PlK   = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [FlitW-1:0] flit_i,
    input  logic [      1:0] pre_i,    // {pre_pl, pre_hdr}
    output logic [      1:0] spec_o
);

  localparam int unsigned HdrR = ori_fv_chk_w(HdrK);
  localparam int unsigned PlR = ori_fv_chk_w(PlK);
  localparam int unsigned HdrCwW = HdrK + HdrR;
  localparam int unsigned PlCwW = PlK + PlR;

  `ORI_ASSERT_INIT(FlitSplit, FlitW == HdrCwW + PlCwW)

  `ORI_FV_COLS(hdr, HdrK, HdrR, HdrCwW)
  `ORI_FV_COLS(pl, PlK, PlR, PlCwW)

  logic [HdrR-1:0] hs;
  logic [ PlR-1:0] ps;
  logic            hc;
  logic            pc;

  always_comb begin : verdict
    hs = '0;
    ps = '0;
    hc = 1'b0;
    pc = 1'b0;
    for (int unsigned i = 0; i < HdrCwW; i++) if (flit_i[PlCwW+i]) hs ^= hdr_col[i];
    for (int unsigned i = 0; i < PlCwW; i++) if (flit_i[i]) ps ^= pl_col[i];
    for (int unsigned i = 0; i < HdrCwW; i++) if (hs == hdr_col[i]) hc = 1'b1;
    for (int unsigned i = 0; i < PlCwW; i++) if (ps == pl_col[i]) pc = 1'b1;
    spec_o = valid_i ? {(ps != '0) && !pc, (hs != '0) && !hc} : 2'b00;
  end

  `ORI_FV_ASSERT(PreDetRule, clk_i, rst_ni, pre_i == spec_o)

endmodule
