// ori_credit_counter_fv: SymbiYosys harness of ori_credit_counter. Assumptions: a reset in the
// first cycle and the rules of the credit loop (no consume without avail_o, no credit return
// while all credits are home). The properties, the loop rules and the count model are those of
// ori_credit_counter_sva_chk. The counter and the checker are instantiated once, here, for the
// proof (FORMAL: immediate form) and the simulation bench (concurrent form), so that both check
// the same statements; the outputs give a bench the counter's outputs.
`include "ori_fv_prop.svh"

module ori_credit_counter_fv #(
    parameter  int unsigned Depth  = 6,
    // Derived width, not set by the instance.
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              consume_i,
    input  logic              return_i,
    // Counter outputs
    output logic              avail_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  ori_credit_counter #(
      .Depth(Depth)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .consume_i,
      .return_i,
      .avail_o,
      .full_o,
      .count_o
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)
`endif

  ori_credit_counter_sva_chk #(
      .Depth(Depth)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .consume_i,
      .return_i,
      .avail_i(avail_o),
      .full_i (full_o),
      .count_i(count_o)
  );

endmodule
