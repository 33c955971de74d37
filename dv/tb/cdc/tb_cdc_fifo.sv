// tb (cdc_fifo_*): ori_cdc_fifo at Depth 8 and 32, each on its own pair of free-running clocks
// of periods WrPeriodPs and RdPeriodPs with random start phases, checked by
// ori_tb_cdc_fifo_checker: no word lost, duplicated or reordered under random stalls on both
// sides, full throughput without stalls, write-to-read latency, fill to Depth, reset of both
// sides under traffic and restart. RESULT names start with cdc_fifo_<WrMhz>_<RdMhz>_d<Depth>.
module tb #(
    parameter int unsigned WrPeriodPs = 2500,
    parameter int unsigned RdPeriodPs = 2000,
    parameter int unsigned WrMhz      = 400,
    parameter int unsigned RdMhz      = 500
);
  import ori_tb_cdc_fifo_pkg::*;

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
      #((MinPhasePs + $urandom_range(WrPeriodPs)) * 1ps);
      forever begin
        #((WrPeriodPs / 2) * 1ps) wr_clk = ~wr_clk;
      end
    end

    initial begin : gen_rd_clk
      rd_clk = 1'b0;
      #((MinPhasePs + $urandom_range(RdPeriodPs)) * 1ps);
      forever begin
        #((RdPeriodPs / 2) * 1ps) rd_clk = 1'b1;
        #((RdPeriodPs / 2) * 1ps) rd_clk = 1'b0;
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
      fifo_checker = new(fifo_if, $sformatf("cdc_fifo_%0d_%0d_d%0d", WrMhz, RdMhz, Depth),
                         WrPeriodPs, RdPeriodPs);
      ori_tb_cell_pkg::ori_tb_cell_runs::run(fifo_checker);
    end
  end

  initial ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumDepths, "the CDC FIFO checks", TimeoutNs);
endmodule
