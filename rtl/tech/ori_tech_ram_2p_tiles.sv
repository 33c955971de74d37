// ori_tech_ram_2p_tiles: the macro implementation of ori_tech_ram_2p (same ports and timing),
// tiled from one kind of the ASAP7 platform's register files fakeregfile_<D>x<W> (one read and
// one write port, read data one cycle after the read edge). The kind is the one of least
// total macro area for Depth words of Lanes lanes; banks tile the depth (the upper address
// bits select the bank), columns tile the width of each lane (a lane never shares a macro
// word with another lane, so a lane write enable is the macro write enable of its columns).
// The macro write mask is driven all ones.
// Read path: the bank of the last read is registered and selects the banks' outputs. The
// macro output is defined only after a read edge, so a register keeps the last read word and
// rd_data_o takes it in the cycles after the first one.
// Both macro clocks are clk_i. Used only under SYNTHESIS or ORI_MACRO_MODELS.
`include "ori_assert.svh"

module ori_tech_ram_2p_tiles #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [Lanes-1:0] wr_be_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  // Kind, shape and count of the tiling: ori_tech_pkg (least total macro area).
  localparam int unsigned Kind = ori_tech_pkg::regfile_kind(Width, Depth, Lanes);
  localparam int unsigned MacroD = ori_tech_pkg::regfile_depth(Kind);
  localparam int unsigned MacroW = ori_tech_pkg::regfile_width(Kind);
  localparam int unsigned MacroAw = $clog2(MacroD);
  localparam int unsigned LaneW = Width / Lanes;
  localparam int unsigned Cols = (LaneW + MacroW - 1) / MacroW;
  localparam int unsigned Banks = (Depth + MacroD - 1) / MacroD;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PadW = Cols * MacroW;

  `ORI_ASSERT_INIT(LanesDivideWidth, (Lanes >= 1) && (LaneW * Lanes == Width))

  // Macro address and bank of each port.
  logic [MacroAw-1:0] wr_word;
  logic [MacroAw-1:0] rd_word;
  logic [  BankW-1:0] wr_bank;
  logic [  BankW-1:0] rd_bank;

  if (Banks > 1) begin : g_banked
    assign wr_word = wr_addr_i[MacroAw-1:0];
    assign rd_word = rd_addr_i[MacroAw-1:0];
    assign wr_bank = BankW'(wr_addr_i >> MacroAw);
    assign rd_bank = BankW'(rd_addr_i >> MacroAw);
  end else begin : g_one_bank
    assign wr_word = MacroAw'(wr_addr_i);
    assign rd_word = MacroAw'(rd_addr_i);
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  // Tiles: bank b, lane l, column c holds bits [c * MacroW +: MacroW] of lane l, zero padded.
  logic [Banks-1:0][Lanes-1:0][PadW-1:0] tile_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      logic [PadW-1:0] lane_wdata;
      logic            tile_wen;
      logic            tile_ren;

      assign lane_wdata = PadW'(wr_data_i[l*LaneW+:LaneW]);
      assign tile_wen   = wr_en_i && wr_be_i[l] && (wr_bank == BankW'(b));
      assign tile_ren   = rd_en_i && (rd_bank == BankW'(b));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (tile_wen),
              .waddr_in (wr_word),
              .wdata_in (lane_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .ren_in   (tile_ren),
              .raddr_in (rd_word),
              .rdata_out(tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (tile_wen),
              .waddr_in (wr_word),
              .wdata_in (lane_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .ren_in   (tile_ren),
              .raddr_in (rd_word),
              .rdata_out(tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .wen_in   (tile_wen),
              .waddr_in (wr_word),
              .wdata_in (lane_wdata[c*MacroW+:MacroW]),
              .wmask_in ({MacroW{1'b1}}),
              .ren_in   (tile_ren),
              .raddr_in (rd_word),
              .rdata_out(tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end
      end
    end
  end

  // Read data: the bank of the last read; afterwards the kept word.
  logic             rd_q;
  logic [BankW-1:0] rd_bank_q;
  logic [Width-1:0] bank_word;
  logic [Width-1:0] hold_q;

  logic [BankW-1:0] sel_bank;

  assign sel_bank = (Banks > 1) ? rd_bank_q : '0;

  always_comb begin : bank_select
    for (int unsigned l = 0; l < Lanes; l++) begin
      bank_word[l*LaneW+:LaneW] = tile_rdata[sel_bank][l][LaneW-1:0];
    end
  end

  // rd_q and rd_bank_q qualify the read data and have no reset, like the RAM they belong to:
  // rd_data_o is undefined until the first read, whatever their initial values.
  always_ff @(posedge clk_i) begin : read_track
    rd_q <= rd_en_i;
    if (rd_en_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  always_ff @(posedge clk_i) begin : read_hold
    if (rd_q) begin
      hold_q <= bank_word;
    end
  end

  assign rd_data_o = rd_q ? bank_word : hold_q;

  if (Banks > 1) begin : g_bank_chk
    `ORI_ASSERT(RdBankInRange, rd_en_i |-> (32'(rd_bank) < Banks), clk_i, 1'b1)
  end

endmodule
