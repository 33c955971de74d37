// ori_parity: even parity over Width bits, parity_o = ^data_i. Storing data_i together with
// parity_o gives a word of even weight; a stored word whose recomputed parity differs from the
// stored bit has an odd number of flipped bits.
// Combinational, no clock and no state.
`include "ori_assert.svh"

module ori_parity #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] data_i,   // protected bits
    output logic             parity_o  // even parity bit
);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)

  assign parity_o = ^data_i;

endmodule
