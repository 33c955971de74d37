// ori_fifo_sva_chk: the properties of ori_fifo_fv as concurrent assertions, for a simulation
// bench (dv/tests/formal_sva_fifo). Same occupancy model and two tracked words (A, then B),
// chosen by track_a_i / track_b_i. reads_a_o and reads_b_o count the tracked words checked,
// so that a bench can show the data properties were exercised.
module ori_fifo_sva_chk #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned DataW  = 8,
    // Derived width, not set by the instance.
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // FIFO ports
    input  logic                     clr_i,
    input  logic                     wr_valid_i,
    input  logic                     wr_ready_i,
    input  logic        [ DataW-1:0] wr_data_i,
    input  logic                     rd_valid_i,
    input  logic                     rd_ready_i,
    input  logic        [ DataW-1:0] rd_data_i,
    input  logic        [LevelW-1:0] level_i,
    // Tracked word selection
    input  logic                     track_a_i,
    input  logic                     track_b_i,
    // Statistics
    output int unsigned              reads_a_o,
    output int unsigned              reads_b_o
);

  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  logic push;
  logic pop;
  assign push = wr_valid_i && wr_ready_i;
  assign pop  = rd_valid_i && rd_ready_i;

  logic [LevelW:0] model_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
    end else if (clr_i) begin
      model_q <= '0;
    end else begin
      model_q <= model_q + (LevelW + 1)'(push) - (LevelW + 1)'(pop);
    end
  end

  logic              a_armed_q;
  logic [LevelW-1:0] a_pos_q;
  logic [ DataW-1:0] a_data_q;
  logic              b_armed_q;
  logic [LevelW-1:0] b_pos_q;
  logic [ DataW-1:0] b_data_q;
  logic              take_a;
  logic              take_b;
  logic              read_a;
  logic              read_b;
  logic [LevelW-1:0] ahead;
  assign ahead  = level_i - LevelW'(pop);
  assign take_a = push && track_a_i && !a_armed_q && !b_armed_q;
  assign take_b = push && track_b_i && a_armed_q && !take_a && !b_armed_q;
  assign read_a = pop && a_armed_q && a_pos_q == '0;
  assign read_b = pop && b_armed_q && b_pos_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_armed_q <= 1'b0;
      b_armed_q <= 1'b0;
    end else if (clr_i) begin
      a_armed_q <= 1'b0;
      b_armed_q <= 1'b0;
    end else begin
      if (take_a) begin
        a_armed_q <= 1'b1;
      end else if (read_a) begin
        a_armed_q <= 1'b0;
      end
      if (take_b) begin
        b_armed_q <= 1'b1;
      end else if (read_b) begin
        b_armed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_a) begin
      a_pos_q  <= ahead;
      a_data_q <= wr_data_i;
    end else if (pop && a_pos_q != '0) begin
      a_pos_q <= a_pos_q - 1'b1;
    end
    if (take_b) begin
      b_pos_q  <= ahead;
      b_data_q <= wr_data_i;
    end else if (pop && b_pos_q != '0) begin
      b_pos_q <= b_pos_q - 1'b1;
    end
  end

  // Statistics only: start at zero and are never reset, so they span the whole run.
  int unsigned reads_a_q;
  int unsigned reads_b_q;
  initial begin
    reads_a_q = 0;
    reads_b_q = 0;
  end
  always @(posedge clk_i) begin
    if (rst_ni && !clr_i && read_a) reads_a_q <= reads_a_q + 1;
    if (rst_ni && !clr_i && read_b) reads_b_q <= reads_b_q + 1;
  end
  assign reads_a_o = reads_a_q;
  assign reads_b_o = reads_b_q;

  LevelMatchesModel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, level_i} == model_q);
  // Constant true where Depth + 1 is a power of two (level_o has no spare code).
  /* verilator lint_off CMPCONST */
  LevelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i <= FullLevel);
  /* verilator lint_on CMPCONST */
  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_q <= (LevelW + 1)'(Depth));
  NoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> model_q != '0);
  WrReadyDecode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ready_i == (level_i != FullLevel));
  RdValidDecode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i == (level_i != '0));
  TrackedAData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_a |-> rd_data_i == a_data_q);
  TrackedBData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_b |-> rd_data_i == b_data_q);
  TrackedOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (a_armed_q && b_armed_q) |-> a_pos_q < b_pos_q);
  TrackedAInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_armed_q |-> a_pos_q < level_i);
  TrackedBInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_armed_q |-> b_pos_q < level_i);

endmodule
