// ori_tech_ram_1p: technology wrapper of a synchronous one-port RAM, Depth words of Width
// bits. Behavioural model; the implementation flow maps arrays over 4,096 bits to the
// platform's one-port SRAM macros (no write mask) and leaves smaller ones in flops.
// Access: one per cycle, when req_i is high. we_i = 1 writes wdata_i at addr_i at the edge;
// we_i = 0 reads addr_i, and rdata_o shows the word from the next cycle on (latency one
// cycle). rdata_o holds the last read word through idle and write cycles.
// No reset: the contents and rdata_o are undefined until written and read; callers never use
// a word they have not written.
`include "ori_assert.svh"

module ori_tech_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    // Clock
    input  logic                     clk_i,
    // Access
    input  logic                     req_i,    // access this cycle
    input  logic                     we_i,     // 1: write, 0: read
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    // Read data
    output logic [        Width-1:0] rdata_o   // read data next cycle
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);

  `ORI_ASSERT_INIT(WidthInRange, Width >= 1)
  `ORI_ASSERT_INIT(DepthInRange, Depth >= 2)

  logic [Width-1:0] mem_q   [Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin : mem_write
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin : mem_read
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Address range, only where the address width can hold values beyond Depth - 1. No reset
  // pin: the assertion is always enabled.
  if (Depth < (1 << AddrW)) begin : g_addr_range_chk
    `ORI_ASSERT(AddrInRange, req_i |-> (addr_i <= LastAddr), clk_i, 1'b1)
  end

endmodule
