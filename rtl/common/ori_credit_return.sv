// ori_credit_return: credit return register of a receiver with NumVc VC buffers of Depth
// entries each. Per VC a credit falls due for each flit that leaves the buffer (leave_i) and
// for each flit discarded at arrival (disc_i); both may fall due in the same cycle.
// credit_o (the link's backward credits) is a register: it is set in the cycle after a credit
// fell due, one per VC and cycle. When two fall due together the second is kept in a per-VC
// owed count and sent in a later cycle without a new one; no credit is lost.
// Bound: buffered flits, owed credits and credits in flight of a VC together never exceed
// the buffer depth, so the owed count stays within Depth (assertion OwedBounded).
// Latency: due in cycle t -> credit_o in cycle t+1 (or later, when owed).
`include "ori_assert.svh"

module ori_credit_return #(
    parameter int unsigned NumVc = 3,
    parameter int unsigned Depth = 6
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Credits due in this cycle, per VC
    input  logic [NumVc-1:0] leave_i,  // a flit left the buffer (or was removed from it)
    input  logic [NumVc-1:0] disc_i,   // an arriving flit was discarded
    // Credits to the sender (register output)
    output logic [NumVc-1:0] credit_o
);

  localparam int unsigned OwedW = $clog2(Depth + 1);
  localparam logic [OwedW-1:0] MaxOwed = OwedW'(Depth);

  `ORI_ASSERT_INIT(NumVcInRange, NumVc >= 1)
  `ORI_ASSERT_INIT(DepthInRange, Depth >= 1)

  logic [NumVc-1:0]            credit_d;
  logic [NumVc-1:0]            credit_q;
  logic [NumVc-1:0][OwedW-1:0] owed_d;
  logic [NumVc-1:0][OwedW-1:0] owed_q;

  // Two due: send one, owe one. One due: send it. None due: send an owed one if any. The
  // count update is a select among owed_q, owed_q + 1 and owed_q - 1.
  always_comb begin : credit_next
    for (int unsigned v = 0; v < NumVc; v++) begin
      logic owed_any;
      owed_any    = (owed_q[v] != '0);
      credit_d[v] = leave_i[v] || disc_i[v] || owed_any;
      owed_d[v]   = owed_q[v];
      if (leave_i[v] && disc_i[v]) begin
        owed_d[v] = owed_q[v] + 1'b1;
      end else if (!leave_i[v] && !disc_i[v] && owed_any) begin
        owed_d[v] = owed_q[v] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : credit_reg
    if (!rst_ni) begin
      credit_q <= '0;
      owed_q   <= '0;
    end else begin
      credit_q <= credit_d;
      owed_q   <= owed_d;
    end
  end

  assign credit_o = credit_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  for (genvar v = 0; v < NumVc; v++) begin : g_assert
    `ORI_ASSERT(OwedBounded, owed_q[v] <= MaxOwed, clk_i, rst_ni)
  end

endmodule
