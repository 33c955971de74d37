// ori_rst_sync: reset synchronizer, active low. Asserts asynchronously with rst_ni; de-asserts
// synchronously, two rising edges of clk_i after rst_ni rises, through ori_tech_sync (two flops
// reset to 0, a constant 1 shifted in), so that every flop of the domain leaves reset in the
// same cycle.
// scan_mode_i = 1 selects the pin reset rst_ni directly, so that the test controller drives
// the reset of the domain during scan; it is a static test-mode signal, held stable outside
// scan.
// Latency: assertion immediate (combinational from rst_ni), de-assertion after two edges.
`include "ori_assert.svh"

module ori_rst_sync (
    // Clock and pin reset of the domain
    input  logic clk_i,
    input  logic rst_ni,       // asynchronous, active low
    // Test
    input  logic scan_mode_i,  // 1: rst_no follows rst_ni
    // Synchronized reset
    output logic rst_no        // asynchronous assert, synchronous de-assert
);

  localparam int unsigned SyncStages = 2;

  logic rst_sync_n;

  ori_tech_sync #(
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_tech_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_sync_n)
  );

  assign rst_no = scan_mode_i ? rst_ni : rst_sync_n;

endmodule
