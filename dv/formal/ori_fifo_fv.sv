// ori_fifo_fv: SymbiYosys harness of ori_fifo. Every input is free (resets and flushes at any
// time); the only assumption is a reset in the first cycle. ori_fifo and ori_fifo_sva_chk are
// instantiated once, here, for the proof (FORMAL: immediate form) and the simulation benches
// (concurrent form), so that both check the same statements; the outputs give a bench the
// FIFO's outputs and the checker's counts (zero under FORMAL).
`include "ori_fv_prop.svh"

module ori_fifo_fv #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned DataW  = 2,
    // Derived width, not set by the instance.
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clr_i,
    input  logic                     wr_valid_i,
    input  logic        [ DataW-1:0] wr_data_i,
    input  logic                     rd_ready_i,
    input  logic                     track_a_i,   // track the word written in this cycle as A
    input  logic                     track_b_i,   // track the word written in this cycle as B
    // FIFO outputs and checker counts
    output logic                     wr_ready_o,
    output logic        [ DataW-1:0] rd_data_o,
    output logic                     rd_valid_o,
    output logic        [LevelW-1:0] level_o,
    output int unsigned              reads_a_o,
    output int unsigned              reads_b_o
);

  ori_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_dut (
      .clk_i,
      .rst_ni,
      .clr_i,
      .wr_valid_i,
      .wr_ready_o,
      .wr_data_i,
      .rd_valid_o,
      .rd_ready_i,
      .rd_data_o,
      .level_o
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)
`endif

  ori_fifo_sva_chk #(
      .Depth(Depth),
      .DataW(DataW)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .clr_i,
      .wr_valid_i,
      .wr_ready_i(wr_ready_o),
      .wr_data_i,
      .rd_valid_i(rd_valid_o),
      .rd_ready_i,
      .rd_data_i (rd_data_o),
      .level_i   (level_o),
      .track_a_i,
      .track_b_i,
      .reads_a_o,
      .reads_b_o
  );

endmodule
