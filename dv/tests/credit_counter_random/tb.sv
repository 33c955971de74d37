// tb (credit_counter_random): ori_credit_counter with Depth 1, 3, 4 and 6 against a counter
// model: random consumes and returns, zero-bubble consume of a credit that arrives at count 0,
// full and bounds, a 3-cycle credit loop that must stream one flit per cycle, and
// asynchronous reset under traffic.
module tb;
  import ori_tb_credit_counter_pkg::*;

  localparam int unsigned NumDepths = 4;
  localparam int unsigned Depths[NumDepths] = '{1, 3, 4, 6};
  localparam int unsigned TimeoutNs = 2_000_000;

  logic clk;

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  for (genvar g = 0; g < NumDepths; g++) begin : g_depth
    localparam int unsigned Depth = Depths[g];

    ori_tb_credit_counter_if #(.Depth(Depth)) credit_if (.clk);

    ori_credit_counter #(
        .Depth(Depth)
    ) i_credit_counter (
        .clk_i    (clk),
        .rst_ni   (credit_if.rst_n),
        .consume_i(credit_if.consume),
        .return_i (credit_if.ret),
        .avail_o  (credit_if.avail),
        .full_o   (credit_if.full),
        .count_o  (credit_if.count)
    );

    initial begin : run
      ori_tb_credit_counter_checker #(Depth) credit_checker;
      credit_checker = new(credit_if);
      ori_tb_cell_pkg::ori_tb_cell_runs::run(credit_checker);
    end
  end

  initial
    ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumDepths, "the credit counter checks", TimeoutNs);
endmodule
