// ori_link_pre_det_fv: SymbiYosys harness of ori_link_pre_det on configuration CfgIdx (0 edge,
// 2 sensor hub of ori_cfg_pkg) with link_retry = 1: any flit, offered or not (free inputs; the
// unit has no state).
// The property is PreDetRule of ori_link_pre_sva_chk in its immediate form. The sender proof
// (link_sender.sby) takes the verdict of this unit on the offered flit as the marks of a new
// flit; this proof ties that verdict to the flit document's code.
`include "ori_typedef.svh"
`include "ori_fv_prop.svh"

module ori_link_pre_det_fv #(
    parameter int unsigned CfgIdx = 2
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        valid_i,
    input logic [90:0] flit_i
);

  // The configuration of the sender proof (link_retry = 1), so that the unit is the same.
  function automatic ori_pkg::cfg_t retry_cfg();
    ori_pkg::cfg_t c;
    c            = ori_cfg_pkg::cfg_by_index(CfgIdx);
    c.link_retry = 1'b1;
    return c;
  endfunction

  localparam ori_pkg::cfg_t Cfg = retry_cfg();

  `ORI_TYPEDEF_NOC(fv, Cfg)

  localparam int unsigned FlitW = $bits(fv_flit_t);

  logic [1:0] pre;
  logic [1:0] spec;

  ori_link_pre_det #(
      .Cfg   (Cfg),
      .flit_t(fv_flit_t)
  ) u_dut (
      .flit_i   (fv_flit_t'(flit_i[FlitW-1:0])),
      .valid_i  (valid_i),
      .pre_hdr_o(pre[0]),
      .pre_pl_o (pre[1])
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  ori_link_pre_sva_chk #(
      .FlitW(FlitW),
      .HdrK (ori_pkg::hdr_w(Cfg)),
      .PlK  (Cfg.flit_data_w)
  ) u_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .flit_i (flit_i[FlitW-1:0]),
      .pre_i  (pre),
      .spec_o (spec)
  );

  logic unused_spec;
  assign unused_spec = ^spec;
`endif

endmodule
