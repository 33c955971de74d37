// Bench of ori_cdc_fifo_sva_chk: the concurrent-assertion form of the ori_cdc_fifo formal
// properties, on two free-running clocks (periods and phase from parameters), random writes
// and reads in phases that fill and drain the FIFO, and resets under traffic: one asynchronous
// reset asserts both sides at a random time, each side is released by a flop of its own clock.
// The bench fails unless the FIFO was seen full and tracked words A and B were both checked.
module tb #(
    parameter int unsigned Depth      = 8,
    parameter int unsigned DataW      = 8,
    parameter int unsigned WrPeriodPs = 2500,
    parameter int unsigned RdPeriodPs = 2000,
    parameter int unsigned RdPhasePs  = 700,
    parameter int unsigned WrCycles   = 20000
);
  import ori_tb_util_pkg::*;

  localparam realtime WrPeriod = WrPeriodPs * 1ps;
  localparam realtime RdPeriod = RdPeriodPs * 1ps;

  logic                    wr_clk;
  logic                    rd_clk;
  logic                    arst_n;
  logic                    wr_rst_n;
  logic                    rd_rst_n;
  logic                    wr_valid;
  logic                    wr_ready;
  logic        [DataW-1:0] wr_data;
  logic                    rd_valid;
  logic                    rd_ready;
  logic        [DataW-1:0] rd_data;
  logic                    track_a;
  logic                    track_b;
  int unsigned             reads_a;
  int unsigned             reads_b;
  int unsigned             full_edges;
  int unsigned             errors;
  int unsigned             phase;
  bit                      done;

  ori_cdc_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  ori_cdc_fifo_sva_chk #(
      .Depth(Depth),
      .DataW(DataW)
  ) u_chk (
      .wr_clk_i      (wr_clk),
      .wr_rst_ni     (wr_rst_n),
      .wr_valid_i    (wr_valid),
      .wr_ready_i    (wr_ready),
      .wr_data_i     (wr_data),
      .rd_clk_i      (rd_clk),
      .rd_rst_ni     (rd_rst_n),
      .rd_valid_i    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_data_i     (rd_data),
      .wr_bin_i      (u_dut.wr_bin_q),
      .wr_gray_i     (u_dut.wr_gray_q),
      .rd_bin_i      (u_dut.rd_bin_q),
      .rd_gray_i     (u_dut.rd_gray_q),
      .wr_gray_sync_i(u_dut.wr_gray_sync),
      .rd_gray_sync_i(u_dut.rd_gray_sync),
      .mem_i         (u_dut.mem_q),
      .track_a_i     (track_a),
      .track_b_i     (track_b),
      .reads_a_o     (reads_a),
      .reads_b_o     (reads_b),
      .full_edges_o  (full_edges)
  );

  initial begin
    wr_clk = 1'b0;
    forever #(WrPeriod / 2) wr_clk = ~wr_clk;
  end
  initial begin
    rd_clk = 1'b0;
    #(RdPhasePs * 1ps);
    forever #(RdPeriod / 2) rd_clk = ~rd_clk;
  end

  // Per-side reset: asserted with arst_n, released by a flop of the side's clock.
  always_ff @(posedge wr_clk or negedge arst_n) begin
    if (!arst_n) wr_rst_n <= 1'b0;
    else wr_rst_n <= 1'b1;
  end
  always_ff @(posedge rd_clk or negedge arst_n) begin
    if (!arst_n) rd_rst_n <= 1'b0;
    else rd_rst_n <= 1'b1;
  end

  initial begin
    #(WrPeriod * (WrCycles + 2000) + RdPeriod * 2000);
    $error("watchdog: the bench did not finish");
    $display("TEST FAILED");
    $finish;
  end

  // Asynchronous reset pulses at random times, about every 600 write cycles.
  initial begin
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    arst_n = 1'b1;
    #100ps arst_n = 1'b0;
    #(WrPeriod * 3 + 200ps) arst_n = 1'b1;
    // Both delays are at least 100 ps: the ranges start at 100.
    /* verilator lint_off ZERODLY */
    while (!done) begin
      #(WrPeriod * $urandom_range(1200, 100) + $urandom_range(999) * 1ps);
      arst_n = 1'b0;
      #($urandom_range(3000, 100) * 1ps);
      arst_n = 1'b1;
    end
    /* verilator lint_on ZERODLY */
  end

  // Read side: rd_ready random, biased by the phase.
  initial begin
    rd_ready = 1'b0;
    while (!done) begin
      @(posedge rd_clk);
      #(RdPeriod / 4);
      rd_ready = ($urandom_range(3) < (phase == 1 ? 4 : phase == 0 ? 1 : 2));
    end
  end

  initial begin
    errors   = 0;
    done     = 1'b0;
    phase    = 0;
    wr_valid = 1'b0;
    wr_data  = '0;
    track_a  = 1'b0;
    track_b  = 1'b0;
    for (int unsigned c = 0; c < WrCycles; c++) begin
      @(posedge wr_clk);
      #(WrPeriod / 4);
      // Phases of 48 write cycles: fill, drain, balanced.
      phase    = (c / 48) % 3;
      wr_valid = ($urandom_range(3) < (phase == 0 ? 4 : phase == 1 ? 1 : 2));
      wr_data  = DataW'($urandom());
      track_a  = ($urandom_range(7) == 0);
      track_b  = ($urandom_range(7) == 0);
    end
    done = 1'b1;
    $display("write edges full %0d; tracked words checked: A %0d, B %0d", full_edges, reads_a,
             reads_b);
    if (full_edges == 0 || reads_a == 0 || reads_b == 0) begin
      $error("the stimulus did not reach full and both tracked-word checks");
      errors++;
    end
    ori_tb_finish(errors);
  end

endmodule
