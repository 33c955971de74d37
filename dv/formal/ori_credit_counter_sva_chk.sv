// ori_credit_counter_sva_chk: the properties of ori_credit_counter, stated once from the
// specification (common cells document, "ori_credit_counter") against a count model kept here,
// for the SymbiYosys harness ori_credit_counter_fv (immediate form) and the simulation bench
// dv/tests/formal_sva_credit_counter (concurrent form), through the macros of ori_fv_prop.svh:
//   NoConsumeWithoutAvail, NoReturnWhenFull  the credit loop rules of the sender and the
//                      receiver: assumptions in the formal harness, assertions in simulation,
//                      so the bench must keep them;
//   CountMatchesModel  count_o equals the model: Depth after reset, minus one per consume,
//                      plus one per return, unchanged on both or neither;
//   CountInRange       count_o never above Depth;
//   AvailDecode        avail_o exactly when count > 0 or return_i (zero bubble);
//   FullDecode         full_o exactly when count == Depth.
`include "ori_fv_prop.svh"

module ori_credit_counter_sva_chk #(
    parameter  int unsigned Depth  = 6,
    // Derived width, not set by the instance.
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    // Counter ports
    input logic              consume_i,
    input logic              return_i,
    input logic              avail_i,
    input logic              full_i,
    input logic [CountW-1:0] count_i
);

  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  logic [CountW:0] model_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= (CountW + 1)'(Depth);
    end else if (consume_i && !return_i) begin
      model_q <= model_q - 1'b1;
    end else if (return_i && !consume_i) begin
      model_q <= model_q + 1'b1;
    end
  end

  `ORI_FV_ASSUME(NoConsumeWithoutAvail, clk_i, rst_ni, !consume_i || avail_i)
  `ORI_FV_ASSUME(NoReturnWhenFull, clk_i, rst_ni, !return_i || !full_i)
  `ORI_FV_ASSERT(CountMatchesModel, clk_i, rst_ni, {1'b0, count_i} == model_q)
  `ORI_FV_ASSERT(CountInRange, clk_i, rst_ni, count_i <= FullCount)
  `ORI_FV_ASSERT(AvailDecode, clk_i, rst_ni, avail_i == (count_i != '0 || return_i))
  `ORI_FV_ASSERT(FullDecode, clk_i, rst_ni, full_i == (count_i == FullCount))

endmodule
