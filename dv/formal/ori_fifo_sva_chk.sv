// ori_fifo_sva_chk: the properties of ori_fifo, stated once from the specification (common
// cells document, "ori_fifo") against an occupancy model kept here, for the SymbiYosys harness
// ori_fifo_fv (immediate form) and the simulation benches dv/tests/formal_sva_fifo* (concurrent
// form), through the macros of ori_fv_prop.svh:
//   LevelMatchesModel  level_o equals the count of writes minus reads since reset or flush;
//   LevelInRange       level_o never above Depth;
//   NoOverflow         the count of accepted writes minus reads never exceeds Depth;
//   NoUnderflow        no read is accepted when the count is zero;
//   WrReadyDecode      wr_ready_o exactly when level_o != Depth (low when full, also with a
//                      read in the same cycle);
//   RdValidDecode      rd_valid_o exactly when level_o != 0 (no fall-through);
//   TrackedAData, TrackedBData, TrackedOrder, TrackedAInside, TrackedBInside: two tracked
//                      words, A and then B, written at cycles chosen by track_a_i / track_b_i,
//                      are read out with their written data, A first, each after exactly the
//                      entries written before it.
// reads_a_o and reads_b_o (simulation only) count the tracked words checked, so that a bench
// can show the data properties were exercised.
`include "ori_fv_prop.svh"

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

`ifndef FORMAL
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
`else
  assign reads_a_o = 0;
  assign reads_b_o = 0;
`endif

  `ORI_FV_ASSERT(LevelMatchesModel, clk_i, rst_ni, {1'b0, level_i} == model_q)
  // Constant true where Depth + 1 is a power of two (level_o has no spare code).
  /* verilator lint_off CMPCONST */
  `ORI_FV_ASSERT(LevelInRange, clk_i, rst_ni, level_i <= FullLevel)
  /* verilator lint_on CMPCONST */
  `ORI_FV_ASSERT(NoOverflow, clk_i, rst_ni, model_q <= (LevelW + 1)'(Depth))
  `ORI_FV_ASSERT(NoUnderflow, clk_i, rst_ni, !pop || model_q != '0)
  `ORI_FV_ASSERT(WrReadyDecode, clk_i, rst_ni, wr_ready_i == (level_i != FullLevel))
  `ORI_FV_ASSERT(RdValidDecode, clk_i, rst_ni, rd_valid_i == (level_i != '0))
  `ORI_FV_ASSERT(TrackedAData, clk_i, rst_ni, !read_a || rd_data_i == a_data_q)
  `ORI_FV_ASSERT(TrackedBData, clk_i, rst_ni, !read_b || rd_data_i == b_data_q)
  `ORI_FV_ASSERT(TrackedOrder, clk_i, rst_ni, !(a_armed_q && b_armed_q) || a_pos_q < b_pos_q)
  `ORI_FV_ASSERT(TrackedAInside, clk_i, rst_ni, !a_armed_q || a_pos_q < level_i)
  `ORI_FV_ASSERT(TrackedBInside, clk_i, rst_ni, !b_armed_q || b_pos_q < level_i)

endmodule
