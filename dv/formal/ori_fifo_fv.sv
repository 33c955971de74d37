// ori_fifo_fv: SymbiYosys harness of ori_fifo. Every input is free (resets and flushes at any
// time); the only assumption is a reset in the first cycle. The properties are stated from the
// specification (common cells document, "ori_fifo") against an occupancy model kept here:
//   LevelMatchesModel  level_o equals the count of writes minus reads since reset or flush;
//   LevelInRange       level_o never above Depth;
//   NoOverflow         the count of accepted writes minus reads never exceeds Depth;
//   NoUnderflow        no read is accepted when the count is zero;
//   WrReadyDecode      wr_ready_o exactly when level_o != Depth (low when full, also with a
//                      read in the same cycle);
//   RdValidDecode      rd_valid_o exactly when level_o != 0 (no fall-through);
//   TrackedAData, TrackedBData, TrackedOrder: two tracked words, A and then B, written at
//                      cycles chosen by free inputs, are read out with their written data, A
//                      first, each after exactly the entries written before it.
// Immediate assertions only, as Yosys read_slang takes them; ori_fifo_sva_chk states the same
// properties as concurrent assertions for simulation.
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
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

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
  // Reset in the first cycle: init_q is the harness's only register with an initial value
  // (the formal initial state), hence the lint waiver.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_comb if (init_q) assume (!rst_ni);

  logic push;
  logic pop;
  assign push = wr_valid_i && wr_ready;
  assign pop  = rd_valid && rd_ready_i;

  // Occupancy model, with one spare bit so that an overflow would be visible.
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

  // Tracked words: position = number of entries ahead of the word; the word is read by the
  // pop at position 0. A word written with a pop in the same cycle has one entry fewer ahead.
  logic              a_armed_q;
  logic [LevelW-1:0] a_pos_q;
  logic [ DataW-1:0] a_data_q;
  logic              b_armed_q;
  logic [LevelW-1:0] b_pos_q;
  logic [ DataW-1:0] b_data_q;
  logic              take_a;
  logic              take_b;
  logic [LevelW-1:0] ahead;
  assign ahead  = level - LevelW'(pop);
  assign take_a = push && track_a_i && !a_armed_q && !b_armed_q;
  assign take_b = push && track_b_i && a_armed_q && !take_a && !b_armed_q;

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
      end else if (pop && a_armed_q && a_pos_q == '0) begin
        a_armed_q <= 1'b0;
      end
      if (take_b) begin
        b_armed_q <= 1'b1;
      end else if (pop && b_armed_q && b_pos_q == '0) begin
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

  always_comb begin
    if (rst_ni) begin
      LevelMatchesModel : assert ({1'b0, level} == model_q);
      LevelInRange : assert (level <= FullLevel);
      NoOverflow : assert (model_q <= (LevelW + 1)'(Depth));
      NoUnderflow : assert (!pop || model_q != '0);
      WrReadyDecode : assert (wr_ready == (level != FullLevel));
      RdValidDecode : assert (rd_valid == (level != '0));
      if (pop && a_armed_q && a_pos_q == '0) begin
        TrackedAData : assert (rd_data == a_data_q);
      end
      if (pop && b_armed_q && b_pos_q == '0) begin
        TrackedBData : assert (rd_data == b_data_q);
      end
      if (a_armed_q && b_armed_q) begin
        TrackedOrder : assert (a_pos_q < b_pos_q);
      end
      if (a_armed_q) begin
        TrackedAInside : assert (a_pos_q < level);
      end
      if (b_armed_q) begin
        TrackedBInside : assert (b_pos_q < level);
      end
    end
  end
`endif

endmodule
