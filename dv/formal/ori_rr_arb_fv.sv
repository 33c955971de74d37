// ori_rr_arb_fv: SymbiYosys harness of ori_rr_arb. Every input is free; the only assumption is
// a reset in the first cycle. The properties and their pointer model are those of
// ori_rr_arb_sva_chk, instantiated here in their immediate form, so that the proof and the
// simulation benches check the same statements.
`include "ori_fv_prop.svh"

module ori_rr_arb_fv #(
    parameter int unsigned NumReq    = 4,
    parameter int unsigned NumLevels = 1
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic [NumReq-1:0]                          req_i,
    input logic [NumReq-1:0][$clog2(NumLevels+1)-1:0] prio_i,
    input logic                                       update_i
);

  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);

  logic [NumReq-1:0] gnt;
  logic [  IdxW-1:0] gnt_idx;
  logic              gnt_valid;

  ori_rr_arb #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .req_i,
      .prio_i,
      .update_i,
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  ori_rr_arb_sva_chk #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .req_i,
      .prio_i,
      .update_i,
      .gnt_i      (gnt),
      .gnt_idx_i  (gnt_idx),
      .gnt_valid_i(gnt_valid),
      .max_wait_o ()
  );
`endif

endmodule
