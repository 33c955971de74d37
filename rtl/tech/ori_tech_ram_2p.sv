// ori_tech_ram_2p: technology wrapper of a synchronous two-port RAM (one write port, one read
// port, one clock), Depth words of Width bits, written in Lanes lanes of Width / Lanes bits.
// Write: wr_en_i writes the lanes enabled in wr_be_i of wr_data_i at wr_addr_i at the edge.
// Read: rd_en_i reads rd_addr_i, and rd_data_o shows the word from the next cycle on (latency
// one cycle); it holds the last read word while rd_en_i is low.
// Read and write of the same address in one cycle: the flop array returns the old word, the
// macro gives an undefined word, so callers do not read a word in the cycle it is written.
// Implementation: under SYNTHESIS (and in simulation under ORI_MACRO_MODELS, with the macro
// models) an array of at least 1,024 bits whose tiling from the platform's register-file macros
// has less liberty area than its bits in flops is tiled (ori_tech_ram_2p_tiles; the rule is
// ori_tech_pkg::ram_2p_macro_fits); every other array, and every array elsewhere, is flops.
// No reset: the contents and rd_data_o are undefined until written and read.
`include "ori_assert.svh"

module ori_tech_ram_2p #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    // Clock
    input  logic             clk_i,
    // Write port
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [Lanes-1:0] wr_be_i = '1,  // lane write enables (all lanes by default)
    // Read port
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o      // read data next cycle
);

  localparam int unsigned LaneW = Width / Lanes;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
`ifdef SYNTHESIS
  localparam bit MacroView = 1'b1;
`elsif ORI_MACRO_MODELS
  localparam bit MacroView = 1'b1;
`else
  localparam bit MacroView = 1'b0;
`endif
  localparam bit UseMacro = MacroView && ori_tech_pkg::ram_2p_macro_fits(Width, Depth, Lanes);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)
  `ORI_ASSERT_INIT(DepthInRange, Depth >= 2)
  `ORI_ASSERT_INIT(LanesDivideWidth, (Lanes >= 1) && (LaneW * Lanes == Width))

  if (UseMacro) begin : g_macro
    ori_tech_ram_2p_tiles #(
        .Width(Width),
        .Depth(Depth),
        .Lanes(Lanes)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .wr_be_i  (wr_be_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : g_flops
    logic [Lanes-1:0][LaneW-1:0] mem_q     [Depth];
    logic [Width-1:0]            rd_data_q;

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      always_ff @(posedge clk_i) begin : mem_write
        if (wr_en_i && wr_be_i[l]) begin
          mem_q[wr_addr_i][l] <= wr_data_i[l*LaneW+:LaneW];
        end
      end
    end

    always_ff @(posedge clk_i) begin : mem_read
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  // Address range, only where the address width can hold values beyond Depth - 1. No reset
  // pin: the assertions are always enabled.
  if (Depth < (1 << AddrW)) begin : g_addr_range_chk
    `ORI_ASSERT(WrAddrInRange, wr_en_i |-> (wr_addr_i <= LastAddr), clk_i, 1'b1)
    `ORI_ASSERT(RdAddrInRange, rd_en_i |-> (rd_addr_i <= LastAddr), clk_i, 1'b1)
  end

endmodule
