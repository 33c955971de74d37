// ori_sync: single-bit synchronizer for a level signal entering the clk_i domain. Wrapper over
// the technology synchronizer ori_tech_sync (Stages flops, reset to ResetValue), so that every
// clock crossing of the design goes through one common cell.
// Latency: q_o follows d_i after Stages edges of clk_i (plus up to one for the metastable
// edge). A pulse shorter than a clk_i period may be lost: only levels, or gray-coded buses
// through one instance per bit, may cross.
`include "ori_assert.svh"

module ori_sync #(
    parameter int unsigned Stages     = 2,
    parameter bit          ResetValue = 1'b0
) (
    // Clock and reset of the receiving domain
    input  logic clk_i,
    input  logic rst_ni,
    // Crossing bit
    input  logic d_i,     // asynchronous to clk_i
    output logic q_o      // synchronized
);

  localparam int unsigned MinStages = 2;

  `ORI_ASSERT_INIT(StagesInRange, Stages >= MinStages)

  ori_tech_sync #(
      .Stages    (Stages),
      .ResetValue(ResetValue)
  ) u_tech_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

endmodule
