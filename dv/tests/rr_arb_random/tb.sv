// tb (rr_arb_random): ori_rr_arb with 1, 3, 5 and 8 requesters, each with one and with three
// priority levels, against a reference arbiter: random requests, levels and updates, a
// fairness phase, a priority phase and asynchronous reset under traffic.
module tb;
  import ori_tb_rr_arb_pkg::*;

  localparam int unsigned NumCfg = 8;
  localparam int unsigned NumReqs[NumCfg] = '{1, 3, 5, 8, 1, 3, 5, 8};
  localparam int unsigned Levels[NumCfg] = '{1, 1, 1, 1, 3, 3, 3, 3};
  localparam int unsigned TimeoutNs = 2_000_000;

  logic clk;

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned NumReq = NumReqs[g];
    localparam int unsigned NumLevels = Levels[g];

    ori_tb_rr_arb_if #(
        .NumReq   (NumReq),
        .NumLevels(NumLevels)
    ) arb_if (
        .clk
    );

    ori_rr_arb #(
        .NumReq   (NumReq),
        .NumLevels(NumLevels)
    ) i_arb (
        .clk_i      (clk),
        .rst_ni     (arb_if.rst_n),
        .req_i      (arb_if.req),
        .prio_i     (arb_if.prio),
        .update_i   (arb_if.update),
        .gnt_o      (arb_if.gnt),
        .gnt_idx_o  (arb_if.gnt_idx),
        .gnt_valid_o(arb_if.gnt_valid)
    );

    initial begin : run
      ori_tb_rr_arb_checker #(NumReq, NumLevels) arb_checker;
      arb_checker = new(arb_if);
      ori_tb_cell_pkg::ori_tb_cell_runs::run(arb_checker);
    end
  end

  initial ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumCfg, "the arbiter checks", TimeoutNs);
endmodule
