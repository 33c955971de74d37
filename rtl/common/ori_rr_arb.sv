// ori_rr_arb: round-robin arbiter with priority levels.
// Among the requesters of the highest requested level (higher prio_i wins; a value above
// NumLevels - 1 counts as the top level, and with NumLevels = 1 prio_i is ignored) the grant
// goes to the first one at or after the round-robin pointer, wrapping at NumReq.
// The pointer is kept as a thermometer mask (bit i set: i is at or after the pointer). The
// grant is the lowest masked request, or the lowest unmasked one when no masked request is
// left: two prefix-OR chains in parallel and a final select, no serial search.
// gnt_o, gnt_idx_o and gnt_valid_o are combinational from req_i, prio_i and the mask
// register. The pointer moves to one past the granted index at the clock edge when update_i
// is high together with a grant (the grant was used); otherwise it holds. Reset: pointer 0.
`include "ori_assert.svh"

module ori_rr_arb #(
    parameter int unsigned NumReq    = 4,
    parameter int unsigned NumLevels = 1   // priority levels, 1 = plain round robin
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Requests
    input logic [NumReq-1:0] req_i,
    input logic [NumReq-1:0][$clog2(NumLevels+1)-1:0] prio_i,  // higher wins
    // Pointer update: the grant of this cycle was used
    input logic update_i,
    // Grant
    output logic [NumReq-1:0] gnt_o,  // one-hot or zero
    output logic [$clog2(NumReq > 1 ? NumReq : 2)-1:0] gnt_idx_o,
    output logic gnt_valid_o
);

  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);
  localparam int unsigned TopLevel = NumLevels - 1;
  localparam int unsigned MaxNumReq = 64;
  localparam int unsigned MaxNumLevels = 16;

  `ORI_ASSERT_INIT(NumReqInRange, (NumReq >= 1) && (NumReq <= MaxNumReq))
  `ORI_ASSERT_INIT(NumLevelsInRange, (NumLevels >= 1) && (NumLevels <= MaxNumLevels))

  logic [NumReq-1:0] top_req;  // requests of the highest requested level
  logic [NumReq-1:0] masked_req;  // top-level requests at or after the pointer
  logic [NumReq-1:0] gnt_masked;  // lowest top-level request at or after the pointer
  logic [NumReq-1:0] gnt_any;  // lowest top-level request
  logic [NumReq-1:0] gnt;
  logic [NumReq-1:0] mask_d;
  logic [NumReq-1:0] mask_q;

  // ------------------------------------------------------------------------------------------
  // Priority levels: the last level with a request wins. NumLevels is small (one comparator
  // per requester and level, then a NumLevels-deep select).
  // ------------------------------------------------------------------------------------------
  always_comb begin : level_select
    logic [NumReq-1:0] lvl_req;
    top_req = '0;
    for (int unsigned lvl = 0; lvl < NumLevels; lvl++) begin
      for (int unsigned i = 0; i < NumReq; i++) begin
        if (lvl == TopLevel) begin
          lvl_req[i] = req_i[i] && (prio_i[i] >= PrioW'(lvl));
        end else begin
          lvl_req[i] = req_i[i] && (prio_i[i] == PrioW'(lvl));
        end
      end
      if (|lvl_req) top_req = lvl_req;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Round robin: the lowest set bit of the masked and of the unmasked requests are found in
  // parallel (prefix OR of the bits below each one); the select comes last, so the OR
  // reduction of the masked requests is off the prefix chains.
  // ------------------------------------------------------------------------------------------
  function automatic logic [NumReq-1:0] lowest_set(input logic [NumReq-1:0] vec);
    logic [NumReq-1:0] result;
    logic              below;
    below = 1'b0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      result[i] = vec[i] && !below;
      below     = below || vec[i];
    end
    return result;
  endfunction

  assign masked_req = top_req & mask_q;
  assign gnt_masked = lowest_set(masked_req);
  assign gnt_any    = lowest_set(top_req);
  assign gnt        = (|masked_req) ? gnt_masked : gnt_any;

  always_comb begin : gnt_encode
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (gnt[i]) gnt_idx_o = gnt_idx_o | IdxW'(i);
    end
  end

  assign gnt_o       = gnt;
  assign gnt_valid_o = |top_req;

  // ------------------------------------------------------------------------------------------
  // Pointer: after a used grant at index g the mask covers g+1 .. NumReq-1. A grant at the
  // last index leaves the mask empty, so the next search starts at index 0.
  // ------------------------------------------------------------------------------------------
  always_comb begin : mask_next
    logic below;
    mask_d = mask_q;
    below  = 1'b0;
    if (update_i && gnt_valid_o) begin
      for (int unsigned i = 0; i < NumReq; i++) begin
        mask_d[i] = below;
        below     = below || gnt[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mask_reg
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(GntOneHot0, gnt_o, clk_i, rst_ni)
  `ORI_ASSERT(GntOnlyToReq, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `ORI_ASSERT(GntWhenReq, (|req_i) |-> gnt_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(GntValidIsAnyGnt, gnt_valid_o == (|gnt_o), clk_i, rst_ni)
  `ORI_ASSERT(GntIdxMatchesGnt, gnt_valid_o |-> gnt_o[gnt_idx_o], clk_i, rst_ni)

endmodule
