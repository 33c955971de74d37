// ori_tech_ram_1p_tiles: the macro implementation of ori_tech_ram_1p (same ports and timing),
// tiled from one kind of the ASAP7 platform's one-port SRAMs fakeram7_<D>x<W> (chip enable,
// write enable, no write mask, read data one cycle after the read edge). The kind is the one
// of least total macro area for Depth words of Lanes lanes; banks tile the depth (the upper
// address bits select the bank), columns tile the width of each lane. The macro has no write
// mask, so lane write enables come from width tiling: a lane never shares a macro word with
// another lane, and a write enables only the columns of its enabled lanes.
// Read path: the bank of the last read is registered and selects the banks' outputs. The
// macro output is defined only after a read edge, so a register keeps the last read word and
// rdata_o takes it through idle and write cycles. Used only under SYNTHESIS or
// ORI_MACRO_MODELS.
`include "ori_assert.svh"

module ori_tech_ram_1p_tiles #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] be_i,
    output logic [Width-1:0] rdata_o
);

  // Kind, shape and count of the tiling: ori_tech_pkg (least total macro area).
  localparam int unsigned Kind = ori_tech_pkg::sram_kind(Width, Depth, Lanes);
  localparam int unsigned MacroD = ori_tech_pkg::sram_depth(Kind);
  localparam int unsigned MacroW = ori_tech_pkg::sram_width(Kind);
  localparam int unsigned MacroAw = $clog2(MacroD);
  localparam int unsigned LaneW = Width / Lanes;
  localparam int unsigned Cols = (LaneW + MacroW - 1) / MacroW;
  localparam int unsigned Banks = (Depth + MacroD - 1) / MacroD;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PadW = Cols * MacroW;

  `ORI_ASSERT_INIT(LanesDivideWidth, (Lanes >= 1) && (LaneW * Lanes == Width))

  logic [MacroAw-1:0] word;
  logic [  BankW-1:0] bank;

  if (Banks > 1) begin : g_banked
    assign word = addr_i[MacroAw-1:0];
    assign bank = BankW'(addr_i >> MacroAw);
  end else begin : g_one_bank
    assign word = MacroAw'(addr_i);
    assign bank = '0;
  end

  // Tiles: bank b, lane l, column c holds bits [c * MacroW +: MacroW] of lane l, zero padded.
  logic [Banks-1:0][Lanes-1:0][PadW-1:0] tile_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      logic [PadW-1:0] lane_wdata;
      logic            tile_ce;

      assign lane_wdata = PadW'(wdata_i[l*LaneW+:LaneW]);
      // A read enables every lane of the bank; a write only the enabled lanes.
      assign tile_ce    = req_i && (bank == BankW'(b)) && (!we_i || be_i[l]);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == 0) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (lane_wdata[c*MacroW+:MacroW]),
              .rd_out (tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end else if (Kind == 1) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (lane_wdata[c*MacroW+:MacroW]),
              .rd_out (tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end else if (Kind == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (lane_wdata[c*MacroW+:MacroW]),
              .rd_out (tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (lane_wdata[c*MacroW+:MacroW]),
              .rd_out (tile_rdata[b][l][c*MacroW+:MacroW])
          );
        end
      end
    end
  end

  // Read data: the bank of the last read; afterwards the kept word.
  logic             rd_q;
  logic [BankW-1:0] rd_bank_q;
  logic [BankW-1:0] sel_bank;
  logic [Width-1:0] bank_word;
  logic [Width-1:0] hold_q;

  assign sel_bank = (Banks > 1) ? rd_bank_q : '0;

  always_comb begin : bank_select
    for (int unsigned l = 0; l < Lanes; l++) begin
      bank_word[l*LaneW+:LaneW] = tile_rdata[sel_bank][l][LaneW-1:0];
    end
  end

  // rd_q and rd_bank_q qualify the read data and have no reset, like the RAM they belong to:
  // rdata_o is undefined until the first read, whatever their initial values.
  always_ff @(posedge clk_i) begin : read_track
    rd_q <= req_i && !we_i;
    if (req_i && !we_i) begin
      rd_bank_q <= bank;
    end
  end

  always_ff @(posedge clk_i) begin : read_hold
    if (rd_q) begin
      hold_q <= bank_word;
    end
  end

  assign rdata_o = rd_q ? bank_word : hold_q;

  if (Banks > 1) begin : g_bank_chk
    `ORI_ASSERT(BankInRange, req_i |-> (32'(bank) < Banks), clk_i, 1'b1)
  end

endmodule
