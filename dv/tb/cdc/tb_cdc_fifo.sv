// tb (cdc_fifo_*): ori_cdc_fifo at Depth 8 and 32, each on its own pair of free-running clocks
// of periods wr_period_ps and rd_period_ps with random start phases, checked by
// ori_tb_cdc_fifo_checker: no word lost, duplicated or reordered under random stalls on both
// sides, full throughput without stalls, write-to-read latency, fill to Depth, reset of both
// sides under traffic and restart. RESULT names start with cdc_fifo_<wr_mhz>_<rd_mhz>_d<Depth>.
// The clock pair is a run-time choice of the test (+cdc_wr_period_ps, +cdc_rd_period_ps,
// +cdc_wr_mhz, +cdc_rd_mhz, each required: a run without one fails at time zero), so that every
// cdc_fifo_* test runs on one simulator build.
module tb;
  import ori_tb_cdc_fifo_pkg::*;

  // Value of the required plusarg +<name>=<decimal>; a missing one ends the run with an error.
  function automatic int unsigned clock_arg(string name);
    int unsigned value;
    if (!$value$plusargs({name, "=%d"}, value)) begin
      $fatal(1, "tb_cdc_fifo: plusarg +%s=<value> missing", name);
    end
    return value;
  endfunction

  // Read before any initial block runs, so the clock processes see the test's values at time
  // zero as they saw the former parameters.
  int unsigned wr_period_ps = clock_arg("cdc_wr_period_ps");
  int unsigned rd_period_ps = clock_arg("cdc_rd_period_ps");
  int unsigned wr_mhz = clock_arg("cdc_wr_mhz");
  int unsigned rd_mhz = clock_arg("cdc_rd_mhz");

  localparam int unsigned NumDepths = 2;
  localparam int unsigned Depths[NumDepths] = '{8, 32};
  localparam int unsigned DataW = 32;
  localparam int unsigned TimeoutNs = 3_000_000;
  localparam int unsigned MinPhasePs = 100;

  typedef logic [DataW-1:0] data_t;


  for (genvar g = 0; g < NumDepths; g++) begin : g_depth
    localparam int unsigned Depth = Depths[g];

    logic wr_clk;
    logic rd_clk;

    ori_tb_cdc_fifo_if #(
        .DataW(DataW)
    ) fifo_if (
        .wr_clk,
        .rd_clk
    );

    // Free-running clocks with random start phases; the read clock takes a requested
    // stretch of one low phase.
    initial begin : gen_wr_clk
      wr_clk = 1'b0;
      #((MinPhasePs + $urandom_range(wr_period_ps)) * 1ps);
      forever begin
        #((wr_period_ps / 2) * 1ps) wr_clk = ~wr_clk;
      end
    end

    initial begin : gen_rd_clk
      rd_clk = 1'b0;
      #((MinPhasePs + $urandom_range(rd_period_ps)) * 1ps);
      forever begin
        #((rd_period_ps / 2) * 1ps) rd_clk = 1'b1;
        #((rd_period_ps / 2) * 1ps) rd_clk = 1'b0;
        if (fifo_if.clk_stretch_ps != 0) begin
          #(fifo_if.clk_stretch_ps * 1ps);
          fifo_if.clk_stretch_ps = 0;
        end
      end
    end

    ori_cdc_fifo #(
        .Depth (Depth),
        .data_t(data_t)
    ) i_dut (
        .wr_clk_i  (wr_clk),
        .wr_rst_ni (fifo_if.wr_rst_n),
        .wr_valid_i(fifo_if.wr_valid),
        .wr_ready_o(fifo_if.wr_ready),
        .wr_data_i (fifo_if.wr_data),
        .rd_clk_i  (rd_clk),
        .rd_rst_ni (fifo_if.rd_rst_n),
        .rd_valid_o(fifo_if.rd_valid),
        .rd_ready_i(fifo_if.rd_ready),
        .rd_data_o (fifo_if.rd_data)
    );

    initial begin : run
      ori_tb_cdc_fifo_checker #(Depth, DataW) fifo_checker;
      fifo_checker = new(
          fifo_if,
          $sformatf(
              "cdc_fifo_%0d_%0d_d%0d", wr_mhz, rd_mhz, Depth
          ),
          wr_period_ps,
          rd_period_ps
      );
      ori_tb_cell_pkg::ori_tb_cell_runs::run(fifo_checker);
    end
  end

  initial ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumDepths, "the CDC FIFO checks", TimeoutNs);
endmodule
