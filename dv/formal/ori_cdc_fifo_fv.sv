// ori_cdc_fifo_fv: SymbiYosys harness of ori_cdc_fifo, run in multiclock mode: wr_clk_i and
// rd_clk_i are free inputs, so the two clocks have any ratio and phase, edges may coincide.
// Reset as the clock-crossing document specifies: one free asynchronous reset arst_ni asserts
// both sides together; each side is released by a flop of its own clock (synchronous release,
// either side first). The properties, counts and tracked words are those of
// ori_cdc_fifo_sva_chk, instantiated here in their immediate form, so that the proof and the
// simulation benches check the same statements. The synchronizer flops are modelled as ideal
// flops (no metastability).
module ori_cdc_fifo_fv #(
    parameter int unsigned Depth = 8,
    parameter int unsigned DataW = 2
) (
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             arst_ni,     // asserts both sides' resets together
    input logic             wr_valid_i,
    input logic [DataW-1:0] wr_data_i,
    input logic             rd_ready_i,
    input logic             track_a_i,   // track the word written at this edge as A
    input logic             track_b_i    // track the word written at this edge as B
);

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             rd_valid;
  logic [DataW-1:0] rd_data;

  ori_cdc_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_dut (
      .wr_clk_i,
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i,
      .wr_ready_o(wr_ready),
      .wr_data_i,
      .rd_clk_i,
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i,
      .rd_data_o (rd_data)
  );

`ifdef FORMAL
  // Per-side reset: asserted with arst_ni, released at an edge of the side's own clock. Both
  // are in reset in the initial state.
  // The two reset flops are the harness's only registers with an initial value (the formal
  // initial state), hence the lint waiver.
  /* verilator lint_off PROCASSINIT */
  logic wr_rst_q = 1'b0;
  logic rd_rst_q = 1'b0;
  always_ff @(posedge wr_clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      wr_rst_q <= 1'b0;
    end else begin
      wr_rst_q <= 1'b1;
    end
  end
  always_ff @(posedge rd_clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      rd_rst_q <= 1'b0;
    end else begin
      rd_rst_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */
  assign wr_rst_n = wr_rst_q;
  assign rd_rst_n = rd_rst_q;

  ori_cdc_fifo_sva_chk #(
      .Depth(Depth),
      .DataW(DataW)
  ) u_chk (
      .wr_clk_i,
      .wr_rst_ni     (wr_rst_n),
      .wr_valid_i,
      .wr_ready_i    (wr_ready),
      .wr_data_i,
      .rd_clk_i,
      .rd_rst_ni     (rd_rst_n),
      .rd_valid_i    (rd_valid),
      .rd_ready_i,
      .rd_data_i     (rd_data),
      .wr_bin_i      (u_dut.wr_bin_q),
      .wr_gray_i     (u_dut.wr_gray_q),
      .rd_bin_i      (u_dut.rd_bin_q),
      .rd_gray_i     (u_dut.rd_gray_q),
      .wr_gray_sync_i(u_dut.wr_gray_sync),
      .rd_gray_sync_i(u_dut.rd_gray_sync),
      .mem_i         (u_dut.mem_q),
      .track_a_i,
      .track_b_i,
      .reads_a_o     (),
      .reads_b_o     (),
      .full_edges_o  ()
  );
`endif

endmodule
