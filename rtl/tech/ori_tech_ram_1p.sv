// ori_tech_ram_1p: technology wrapper of a synchronous one-port RAM, Depth words of Width
// bits, written in Lanes lanes of Width / Lanes bits.
// Access: one per cycle, when req_i is high. we_i = 1 writes the lanes enabled in be_i of
// wdata_i at addr_i at the edge; we_i = 0 reads addr_i, and rdata_o shows the word from the
// next cycle on (latency one cycle). rdata_o holds the last read word through idle and write
// cycles.
// Implementation: under SYNTHESIS (and in simulation under ORI_MACRO_MODELS, with the macro
// models) an array of at least 1,024 bits whose tiling from the platform's one-port SRAM macros
// has less liberty area than its bits in flops is tiled (ori_tech_ram_1p_tiles; the rule is
// ori_tech_pkg::ram_1p_macro_fits); every other array, and every array elsewhere, is flops.
// No reset: the contents and rdata_o are undefined until written and read; callers never use
// a word they have not written.
`include "ori_assert.svh"

module ori_tech_ram_1p #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Lanes = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    // Clock
    input  logic             clk_i,
    // Access
    input  logic             req_i,      // access this cycle
    input  logic             we_i,       // 1: write, 0: read
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Lanes-1:0] be_i = '1,  // lane write enables (all lanes by default)
    // Read data
    output logic [Width-1:0] rdata_o     // read data next cycle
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
  localparam bit UseMacro = MacroView && ori_tech_pkg::ram_1p_macro_fits(Width, Depth, Lanes);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)
  `ORI_ASSERT_INIT(DepthInRange, Depth >= 2)
  `ORI_ASSERT_INIT(LanesDivideWidth, (Lanes >= 1) && (LaneW * Lanes == Width))

  if (UseMacro) begin : g_macro
    ori_tech_ram_1p_tiles #(
        .Width(Width),
        .Depth(Depth),
        .Lanes(Lanes)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .be_i   (be_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Lanes-1:0][LaneW-1:0] mem_q   [Depth];
    logic [Width-1:0]            rdata_q;

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      always_ff @(posedge clk_i) begin : mem_write
        if (req_i && we_i && be_i[l]) begin
          mem_q[addr_i][l] <= wdata_i[l*LaneW+:LaneW];
        end
      end
    end

    always_ff @(posedge clk_i) begin : mem_read
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Address range, only where the address width can hold values beyond Depth - 1. No reset
  // pin: the assertion is always enabled.
  if (Depth < (1 << AddrW)) begin : g_addr_range_chk
    `ORI_ASSERT(AddrInRange, req_i |-> (addr_i <= LastAddr), clk_i, 1'b1)
  end

endmodule
