// ori_onehot_mux: AND-OR multiplexer over NumIn inputs of data_t with a one-hot0 select.
// data_o is the OR of the inputs whose select bit is set: the selected input when sel_i is
// one-hot, all zero when sel_i is zero. No priority chain and no index decode; a select with
// two or more bits set would OR inputs together, which the one-hot0 assertion rules out.
// Combinational, no state. clk_i and rst_ni serve the concurrent assertion only (sampled at
// the clock edge, disabled in reset, so a select that settles within the cycle never fires
// it); synthesis sees no use of them.
`include "ori_assert.svh"

module ori_onehot_mux #(
    parameter int unsigned NumIn  = 2,
    parameter type         data_t = logic
) (
    // Clock and reset, for the assertion only
    input  logic              clk_i,
    input  logic              rst_ni,
    // Select and inputs
    input  logic  [NumIn-1:0] sel_i,   // one-hot0
    input  data_t [NumIn-1:0] data_i,
    // Selected input
    output data_t             data_o
);

  `ORI_ASSERT_INIT(NumInInRange, NumIn >= 1)

  always_comb begin : and_or
    data_o = '0;
    for (int unsigned i = 0; i < NumIn; i++) begin
      if (sel_i[i]) data_o = data_o | data_i[i];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(SelOnehot, sel_i, clk_i, rst_ni)
`ifdef SYNTHESIS
  logic unused_assert_clk;
  assign unused_assert_clk = clk_i ^ rst_ni;
`endif

endmodule
