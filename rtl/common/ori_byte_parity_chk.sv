// ori_byte_parity_chk: checker of odd-parity check bits per byte (ori_byte_parity_gen's
// code): fail_o[i] is set when byte i of data_i with chk_i[i] has an even number of ones;
// any_o is the OR of fail_o. A last partial byte is taken with its missing high bits as zero.
// Combinational, no clock and no state.
`include "ori_assert.svh"

module ori_byte_parity_chk #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned NumChk = (Width + 7) / 8
) (
    input  logic [ Width-1:0] data_i,
    input  logic [NumChk-1:0] chk_i,
    output logic [NumChk-1:0] fail_o,
    output logic              any_o
);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)

  logic [NumChk-1:0] expect_chk;

  ori_byte_parity_gen #(
      .Width(Width)
  ) u_gen (
      .data_i(data_i),
      .chk_o (expect_chk)
  );

  assign fail_o = expect_chk ^ chk_i;
  assign any_o  = |fail_o;

endmodule
