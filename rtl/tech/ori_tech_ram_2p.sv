// ori_tech_ram_2p: technology wrapper of a synchronous two-port RAM (one write port, one read
// port, one clock), Depth words of Width bits. Behavioural model; the implementation flow maps
// arrays over 4,096 bits to the platform's memory macros and leaves smaller ones in flops.
// Write: wr_en_i writes wr_data_i at wr_addr_i at the edge. Read: rd_en_i reads rd_addr_i, and
// rd_data_o shows the word from the next cycle on (latency one cycle); it holds the last read
// word while rd_en_i is low.
// Read and write of the same address in one cycle: this model returns the old word; the
// behaviour of a macro may differ, so callers do not read a word in the cycle it is written.
// No reset: the contents and rd_data_o are undefined until written and read.
`include "ori_assert.svh"

module ori_tech_ram_2p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    // Clock
    input  logic                     clk_i,
    // Write port
    input  logic                     wr_en_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    // Read port
    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o   // read data next cycle
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)
  `ORI_ASSERT_INIT(DepthInRange, Depth >= 2)

  logic [Width-1:0] mem_q     [Depth];
  logic [Width-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin : mem_write
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin : mem_read
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  // Address range, only where the address width can hold values beyond Depth - 1. No reset
  // pin: the assertions are always enabled.
  if (Depth < (1 << AddrW)) begin : g_addr_range_chk
    `ORI_ASSERT(WrAddrInRange, wr_en_i |-> (wr_addr_i <= LastAddr), clk_i, 1'b1)
    `ORI_ASSERT(RdAddrInRange, rd_en_i |-> (rd_addr_i <= LastAddr), clk_i, 1'b1)
  end

endmodule
