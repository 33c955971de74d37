// Bench of ori_fifo_sva_chk in the harness ori_fifo_fv: the concurrent-assertion form of the
// ori_fifo formal properties, on random writes, reads, flushes and resets under traffic, with
// phases that fill and drain the FIFO. The tracked words are chosen at random writes. The bench
// fails unless the FIFO was seen full and empty and tracked words A and B were both read and
// checked.
module tb #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned DataW  = 8,
    parameter int unsigned Cycles = 20000
);
  import ori_tb_util_pkg::*;

  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam realtime ClkPeriod = 2ns;

  logic                     clk;
  logic                     rst_n;
  logic                     clr;
  logic                     wr_valid;
  logic                     wr_ready;
  logic        [ DataW-1:0] wr_data;
  logic                     rd_valid;
  logic                     rd_ready;
  logic        [ DataW-1:0] rd_data;
  logic        [LevelW-1:0] level;
  logic                     track_a;
  logic                     track_b;
  int unsigned              reads_a;
  int unsigned              reads_b;
  int unsigned              errors;
  int unsigned              seen_full;
  int unsigned              seen_empty;

  ori_fifo_fv #(
      .Depth(Depth),
      .DataW(DataW)
  ) u_fv (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clr_i     (clr),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .rd_ready_i(rd_ready),
      .track_a_i (track_a),
      .track_b_i (track_b),
      .wr_ready_o(wr_ready),
      .rd_data_o (rd_data),
      .rd_valid_o(rd_valid),
      .level_o   (level),
      .reads_a_o (reads_a),
      .reads_b_o (reads_b)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial ori_tb_watchdog(ClkPeriod * (Cycles + 1000));

  initial begin
    int unsigned phase;
    errors     = 0;
    seen_full  = 0;
    seen_empty = 0;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_n      = 1'b1;
    rst_n <= #100ps 1'b0;
    clr      = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    track_a  = 1'b0;
    track_b  = 1'b0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 4) rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      if (rst_n && !wr_ready) seen_full++;
      if (rst_n && !rd_valid) seen_empty++;
      #(ClkPeriod / 4);
      rst_n    = ($urandom_range(1999) != 0);
      clr      = ($urandom_range(499) == 0);
      // Phases of 32 cycles: fill (writes more likely), drain, balanced.
      phase    = (c / 32) % 3;
      wr_valid = ($urandom_range(3) < (phase == 0 ? 3 : phase == 1 ? 1 : 2));
      rd_ready = ($urandom_range(3) < (phase == 1 ? 3 : phase == 0 ? 1 : 2));
      wr_data  = DataW'($urandom());
      track_a  = ($urandom_range(3) == 0);
      track_b  = ($urandom_range(3) == 0);
    end
    $display("cycles full %0d, empty %0d; tracked words checked: A %0d, B %0d", seen_full,
             seen_empty, reads_a, reads_b);
    if (seen_full == 0 || seen_empty == 0 || reads_a == 0 || reads_b == 0) begin
      $error("the stimulus did not reach full, empty and both tracked-word checks");
      errors++;
    end
    ori_tb_finish(errors);
  end

endmodule
