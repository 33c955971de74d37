// ori_credit_counter: credit counter of one output VC; Depth is the receiver's buffer depth.
// Resets to Depth (all credits at the sender). consume_i (a flit granted to this VC)
// decrements it, return_i (a credit arriving on the link) increments it; both in one cycle
// leave it unchanged.
// Zero bubble: avail_o is high when the count is nonzero or a credit arrives in this cycle,
// so a credit is usable in the cycle it arrives (combinational path return_i -> avail_o).
// full_o (count == Depth: no flit in flight or buffered downstream) and count_o are register
// outputs. Latency: the count changes at the next edge.
`include "ori_assert.svh"

module ori_credit_counter #(
    parameter int unsigned Depth = 6
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Events
    input  logic                       consume_i,  // a flit was granted to this VC
    input  logic                       return_i,   // a credit arrived on the link
    // Status
    output logic                       avail_o,    // count > 0 or return_i (zero bubble)
    output logic                       full_o,     // count == Depth: all credits home
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  `ORI_ASSERT_INIT(DepthInRange, Depth >= 1)

  logic [CountW-1:0] count_d;
  logic [CountW-1:0] count_q;

  always_comb begin : count_next
    count_d = count_q;
    if (consume_i && !return_i) begin
      count_d = count_q - 1'b1;
    end else if (return_i && !consume_i) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_reg
    if (!rst_ni) begin
      count_q <= FullCount;
    end else begin
      count_q <= count_d;
    end
  end

  assign avail_o = (count_q != '0) || return_i;
  assign full_o  = (count_q == FullCount);
  assign count_o = count_q;

  // ------------------------------------------------------------------------------------------
  // Assertions: a consume needs a credit; a return needs a credit in flight.
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoConsumeWithoutCredit, consume_i |-> avail_o, clk_i, rst_ni)
  `ORI_ASSERT(NoReturnWhenFull, return_i |-> !full_o, clk_i, rst_ni)
  // Count range, only where the count width can hold values beyond Depth.
  if (Depth + 1 < (1 << CountW)) begin : g_count_range_chk
    `ORI_ASSERT(CountInRange, count_q <= FullCount, clk_i, rst_ni)
  end

endmodule
