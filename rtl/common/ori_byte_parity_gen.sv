// ori_byte_parity_gen: odd-parity check bits per byte, as the AXI5 data and address checks
// define them (AXI network interface specification, "AXI5 poison and data check"):
// chk_o[i] = ~^data_i[8i +: 8], so each byte with its check bit has an odd number of ones. A
// last partial byte (Width not a multiple of 8) is taken with its missing high bits as zero.
// One ori_parity cell per byte. Combinational, no clock and no state.
`include "ori_assert.svh"

module ori_byte_parity_gen #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned NumChk = (Width + 7) / 8
) (
    input  logic [ Width-1:0] data_i,
    output logic [NumChk-1:0] chk_o
);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)

  logic [NumChk*8-1:0] data_ext;

  assign data_ext = (NumChk * 8)'(data_i);

  for (genvar i = 0; i < NumChk; i++) begin : g_byte
    logic even;

    ori_parity #(
        .Width(8)
    ) u_parity (
        .data_i  (data_ext[i*8+:8]),
        .parity_o(even)
    );

    assign chk_o[i] = !even;
  end

endmodule
