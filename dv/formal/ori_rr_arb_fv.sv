// ori_rr_arb_fv: SymbiYosys harness of ori_rr_arb. Every input is free; the only assumption is
// a reset in the first cycle. The properties are stated from the specification (common cells
// document, "ori_rr_arb") against a model of the pointer kept here:
//   GntOneHot0, GntOnlyToReq, GntWhenReq, GntValidIsAnyGnt, GntIdxMatchesGnt;
//   GntTopLevel      the granted requester is of the highest requested level;
//   GntIsNextInOrder the grant is the first requester of that level at or after the pointer;
//   GntHeldNoUpdate  without update_i, unchanged requests get the same grant again;
//   GntFair          (NumLevels = 1) a requester that keeps its request sees at most
//                    NumReq - 1 used grants to others before its own.
// Immediate assertions only, as Yosys read_slang takes them; ori_rr_arb_sva_chk states the
// same properties as concurrent assertions for simulation.
module ori_rr_arb_fv #(
    parameter int unsigned NumReq    = 4,
    parameter int unsigned NumLevels = 1
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic [NumReq-1:0]                          req_i,
    input logic [NumReq-1:0][$clog2(NumLevels+1)-1:0] prio_i,
    input logic                                       update_i
);

  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);
  localparam int unsigned WaitW = $clog2(NumReq + 1);
  localparam logic [PrioW-1:0] TopLevel = PrioW'(NumLevels - 1);

  logic [NumReq-1:0] gnt;
  logic [  IdxW-1:0] gnt_idx;
  logic              gnt_valid;

  ori_rr_arb #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .req_i,
      .prio_i,
      .update_i,
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

`ifdef FORMAL
  // Reset in the first cycle: init_q is the harness's only register with an initial value
  // (the formal initial state), hence the lint waiver.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_comb if (init_q) assume (!rst_ni);

  // Level of each request: prio_i, a value above the top level counting as the top level.
  logic [NumReq-1:0][PrioW-1:0] level;
  logic [ PrioW-1:0]            top_level;
  always_comb begin
    top_level = '0;
    for (int i = 0; i < NumReq; i++) begin
      level[i] = (NumLevels == 1) ? '0 : (prio_i[i] > TopLevel ? TopLevel : prio_i[i]);
      if (req_i[i] && level[i] > top_level) top_level = level[i];
    end
  end

  // Pointer model: 0 after reset, one past the granted index (wrapping) on a used grant.
  logic [IdxW-1:0] ptr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (update_i && gnt_valid) begin
      ptr_q <= (32'(gnt_idx) == NumReq - 1) ? '0 : gnt_idx + 1'b1;
    end
  end

  // Expected grant: first top-level requester at or after the pointer, wrapping at NumReq.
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

  // Inputs and grant of the previous cycle, for GntHeldNoUpdate.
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
    prev_gnt_q    <= gnt;
  end

  always_comb begin
    if (rst_ni) begin
      GntOneHot0 : assert ((gnt & (gnt - 1'b1)) == '0);
      GntOnlyToReq : assert ((gnt & ~req_i) == '0);
      GntWhenReq : assert (!(|req_i) || gnt_valid);
      GntValidIsAnyGnt : assert (gnt_valid == (|gnt));
      GntIdxMatchesGnt : assert (!gnt_valid || gnt[gnt_idx]);
      GntTopLevel : assert (!gnt_valid || level[gnt_idx] == top_level);
      GntIsNextInOrder : assert (gnt == exp_gnt);
      if (prev_ok_q && !prev_update_q && prev_req_q == req_i && prev_prio_q == prio_i) begin
        GntHeldNoUpdate : assert (gnt == prev_gnt_q);
      end
    end
  end

  // Fairness: used grants to others while request i is held, since i was last granted.
  if (NumLevels == 1) begin : g_fair
    logic [NumReq-1:0][WaitW-1:0] wait_q;
    for (genvar i = 0; i < NumReq; i++) begin : g_req
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q[i] <= '0;
        end else if (!req_i[i] || (update_i && gnt[i])) begin
          wait_q[i] <= '0;
        end else if (update_i && gnt_valid) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
      always_comb begin
        if (rst_ni) begin
          GntFair : assert (32'(wait_q[i]) <= NumReq - 1);
        end
      end
    end
  end
`endif

endmodule
