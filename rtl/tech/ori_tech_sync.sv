// ori_tech_sync: technology wrapper of the multi-flop synchronizer. Behavioural model: a chain
// of Stages flops clocked by clk_i, all reset to ResetValue by rst_ni (asynchronous, active
// low). d_i comes from another clock domain or is asynchronous; q_o is d_i after Stages edges
// of clk_i, with the metastability of the first flop resolved by the following ones.
// Only single-bit, level signals (or gray-coded buses, one bit changing at a time) may cross
// through it. The flops stay in this module so that the implementation flow can find every
// synchronizer chain by module name.
`include "ori_assert.svh"

module ori_tech_sync #(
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

  logic [Stages-1:0] sync_d;
  logic [Stages-1:0] sync_q;

  always_comb begin : sync_shift
    sync_d = {sync_q[Stages-2:0], d_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sync_reg
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= sync_d;
    end
  end

  assign q_o = sync_q[Stages-1];

endmodule
