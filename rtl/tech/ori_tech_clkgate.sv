// ori_tech_clkgate: technology wrapper of the integrated clock gate (ICG). Behavioural model of
// a latch-based gate: the enable en_i | test_en_i is captured by a latch that is transparent
// while clk_i is low and holds while clk_i is high, and clk_o = clk_i & latched enable.
// The latch removes glitches: an enable that changes while clk_i is high takes effect at the
// next rising edge, never in the middle of a high phase.
// Timing: en_i and test_en_i must settle before the rising edge of clk_i (setup to the latch
// closing), as for a flop. test_en_i forces the clock on for scan shift.
// Under SYNTHESIS the wrapper is the ASAP7 integrated clock-gate cell ICGx2_ASAP7_75t_R
// (latch_posedge_precontrol: ENA functional enable, SE test enable, GCLK gated clock), so the
// flow times the gate as a clock-gating cell; in simulation it is the behavioural model, whose
// enable latch (en_latch) is the one latch the elaboration check accepts.
`include "ori_assert.svh"

module ori_tech_clkgate (
    // Clock in
    input  logic clk_i,
    // Enables
    input  logic en_i,       // functional enable
    input  logic test_en_i,  // scan: clock always on
    // Gated clock
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;

  // Intended latch: the ICG enable latch, transparent while clk_i is low.
  /* verilator lint_off LATCH */
  always_latch begin : icg_en_latch
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_o = clk_i && en_latch;
`endif

endmodule
