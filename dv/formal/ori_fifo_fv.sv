// ori_fifo_fv: SymbiYosys harness of ori_fifo. Every input is free (resets and flushes at any
// time); the only assumption is a reset in the first cycle. The properties and their model are
// those of ori_fifo_sva_chk, instantiated here in their immediate form, so that the proof and
// the simulation benches check the same statements.
`include "ori_fv_prop.svh"

module ori_fifo_fv #(
    parameter int unsigned Depth = 4,
    parameter int unsigned DataW = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic             wr_valid_i,
    input logic [DataW-1:0] wr_data_i,
    input logic             rd_ready_i,
    input logic             track_a_i,   // track the word written in this cycle as A
    input logic             track_b_i    // track the word written in this cycle as B
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic              wr_ready;
  logic              rd_valid;
  logic [ DataW-1:0] rd_data;
  logic [LevelW-1:0] level;

  ori_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_dut (
      .clk_i,
      .rst_ni,
      .clr_i,
      .wr_valid_i,
      .wr_ready_o(wr_ready),
      .wr_data_i,
      .rd_valid_o(rd_valid),
      .rd_ready_i,
      .rd_data_o (rd_data),
      .level_o   (level)
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  ori_fifo_sva_chk #(
      .Depth(Depth),
      .DataW(DataW)
  ) u_chk (
      .clk_i,
      .rst_ni,
      .clr_i,
      .wr_valid_i,
      .wr_ready_i(wr_ready),
      .wr_data_i,
      .rd_valid_i(rd_valid),
      .rd_ready_i,
      .rd_data_i (rd_data),
      .level_i   (level),
      .track_a_i,
      .track_b_i,
      .reads_a_o (),
      .reads_b_o ()
  );
`endif

endmodule
