// ori_top_gate_probe: bound into every ori_tech_clkgate of the fabric by the top-level bench.
// Counts the rising edges of the gate's input and output clocks into ori_top_hook_probe_pkg
// (the difference is the number of suppressed edges), and the input edges at which the test
// enable was low. Drives nothing.
module ori_top_gate_probe (
    input logic clk_i,
    input logic test_en_i,
    input logic clk_o
);

  initial ori_top_hook_probe_pkg::gates++;

  always @(posedge clk_i) begin
    ori_top_hook_probe_pkg::clk_edges++;
    if (test_en_i !== 1'b1) ori_top_hook_probe_pkg::test_en_low_edges++;
  end

  always @(posedge clk_o) ori_top_hook_probe_pkg::gclk_edges++;

endmodule
