// ori_rr_arb_sva_chk: the properties of ori_rr_arb, stated once from the specification
// (common cells document, "ori_rr_arb") against a model of the pointer kept here, for the
// SymbiYosys harness ori_rr_arb_fv (immediate form) and the simulation benches
// dv/tests/formal_sva_rr_arb* (concurrent form), through the macros of ori_fv_prop.svh:
//   GntOneHot0, GntOnlyToReq, GntWhenReq, GntValidIsAnyGnt, GntIdxMatchesGnt;
//   GntTopLevel      the granted requester is of the highest requested level;
//   GntIsNextInOrder the grant is the first requester of that level at or after the pointer;
//   GntHeldNoUpdate  without update_i, unchanged requests get the same grant again;
//   GntFair          (NumLevels = 1) a requester that keeps its request sees at most
//                    NumReq - 1 used grants to others before its own.
// Every port is an input observed from the arbiter's ports. max_wait_o (simulation only)
// reports the largest fairness count reached, so that a bench can show the bound was exercised.
`include "ori_fv_prop.svh"

module ori_rr_arb_sva_chk #(
    parameter  int unsigned NumReq    = 4,
    parameter  int unsigned NumLevels = 1,
    // Derived widths, not set by the instance.
    localparam int unsigned PrioW     = $clog2(NumLevels + 1),
    localparam int unsigned IdxW      = $clog2(NumReq > 1 ? NumReq : 2),
    localparam int unsigned WaitW     = $clog2(NumReq + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Arbiter ports
    input  logic [NumReq-1:0]            req_i,
    input  logic [NumReq-1:0][PrioW-1:0] prio_i,
    input  logic                         update_i,
    input  logic [NumReq-1:0]            gnt_i,
    input  logic [  IdxW-1:0]            gnt_idx_i,
    input  logic                         gnt_valid_i,
    // Statistics
    output logic [ WaitW-1:0]            max_wait_o
);

  localparam logic [PrioW-1:0] TopLevel = PrioW'(NumLevels - 1);

  logic [NumReq-1:0][PrioW-1:0] level;
  logic [ PrioW-1:0]            top_level;
  always_comb begin
    top_level = '0;
    for (int i = 0; i < NumReq; i++) begin
      level[i] = (NumLevels == 1) ? '0 : (prio_i[i] > TopLevel ? TopLevel : prio_i[i]);
      if (req_i[i] && level[i] > top_level) top_level = level[i];
    end
  end

  logic [IdxW-1:0] ptr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (update_i && gnt_valid_i) begin
      ptr_q <= (32'(gnt_idx_i) == NumReq - 1) ? '0 : gnt_idx_i + 1'b1;
    end
  end

  logic [NumReq-1:0] exp_gnt;
  always_comb begin
    int unsigned idx;
    exp_gnt = '0;
    for (int k = NumReq - 1; k >= 0; k--) begin
      idx = 32'(ptr_q) + 32'(k);
      if (idx >= NumReq) idx = idx - NumReq;
      if (req_i[idx] && level[idx] == top_level) begin
        exp_gnt      = '0;
        exp_gnt[idx] = 1'b1;
      end
    end
  end

  // Inputs and grant of the previous cycle, for GntHeldNoUpdate; prev_ok_q is high from the
  // second cycle out of reset, when they belong to a cycle out of reset.
  logic                         prev_ok_q;
  logic [NumReq-1:0]            prev_req_q;
  logic [NumReq-1:0][PrioW-1:0] prev_prio_q;
  logic                         prev_update_q;
  logic [NumReq-1:0]            prev_gnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_ok_q <= 1'b0;
    end else begin
      prev_ok_q <= 1'b1;
    end
  end
  always_ff @(posedge clk_i) begin
    prev_req_q    <= req_i;
    prev_prio_q   <= prio_i;
    prev_update_q <= update_i;
    prev_gnt_q    <= gnt_i;
  end

  `ORI_FV_ASSERT(GntOneHot0, clk_i, rst_ni, (gnt_i & (gnt_i - 1'b1)) == '0)
  `ORI_FV_ASSERT(GntOnlyToReq, clk_i, rst_ni, (gnt_i & ~req_i) == '0)
  `ORI_FV_ASSERT(GntWhenReq, clk_i, rst_ni, !(|req_i) || gnt_valid_i)
  `ORI_FV_ASSERT(GntValidIsAnyGnt, clk_i, rst_ni, gnt_valid_i == (|gnt_i))
  `ORI_FV_ASSERT(GntIdxMatchesGnt, clk_i, rst_ni, !gnt_valid_i || gnt_i[gnt_idx_i])
  `ORI_FV_ASSERT(GntTopLevel, clk_i, rst_ni, !gnt_valid_i || level[gnt_idx_i] == top_level)
  `ORI_FV_ASSERT(GntIsNextInOrder, clk_i, rst_ni, gnt_i == exp_gnt)
  // The previous cycle was out of reset, without update_i, with the same requests and levels.
  logic same_inputs;
  assign same_inputs = prev_ok_q && !prev_update_q && prev_req_q == req_i && prev_prio_q == prio_i;
  `ORI_FV_ASSERT(GntHeldNoUpdate, clk_i, rst_ni, !same_inputs || gnt_i == prev_gnt_q)

  if (NumLevels == 1) begin : g_fair
    logic [NumReq-1:0][WaitW-1:0] wait_q;
    for (genvar i = 0; i < NumReq; i++) begin : g_req
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q[i] <= '0;
        end else if (!req_i[i] || (update_i && gnt_i[i])) begin
          wait_q[i] <= '0;
        end else if (update_i && gnt_valid_i) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
      `ORI_FV_ASSERT(GntFair, clk_i, rst_ni, 32'(wait_q[i]) <= NumReq - 1)
    end
`ifndef FORMAL
    // Statistics only: starts at zero and is never reset, so it spans the whole run.
    logic [WaitW-1:0] max_wait_q;
    initial max_wait_q = '0;
    always @(posedge clk_i) begin
      for (int i = 0; i < NumReq; i++) begin
        if (rst_ni && wait_q[i] > max_wait_q) max_wait_q <= wait_q[i];
      end
    end
    assign max_wait_o = max_wait_q;
`else
    assign max_wait_o = '0;
`endif
  end else begin : g_no_fair
    assign max_wait_o = '0;
  end

endmodule
