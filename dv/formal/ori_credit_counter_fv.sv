// ori_credit_counter_fv: SymbiYosys harness of ori_credit_counter. Assumptions: a reset in the
// first cycle and the rules of the credit loop (no consume without avail_o, no credit return
// while all credits are home). The properties, the loop rules and the count model are those of
// ori_credit_counter_sva_chk, instantiated here in their immediate form, so that the proof and
// the simulation bench check the same statements.
`include "ori_fv_prop.svh"

module ori_credit_counter_fv #(
    parameter int unsigned Depth = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic consume_i,
    input logic return_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              avail;
  logic              full;
  logic [CountW-1:0] count;

  ori_credit_counter #(
      .Depth(Depth)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .consume_i,
      .return_i,
      .avail_o(avail),
      .full_o (full),
      .count_o(count)
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  ori_credit_counter_sva_chk #(
      .Depth(Depth)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .consume_i,
      .return_i,
      .avail_i(avail),
      .full_i (full),
      .count_i(count)
  );
`endif

endmodule
