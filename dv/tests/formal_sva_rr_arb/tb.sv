// Bench of ori_rr_arb_sva_chk in the harness ori_rr_arb_fv: the concurrent-assertion form of the
// ori_rr_arb formal properties, on random requests, priorities and updates, with resets under
// traffic. Requests are held for runs of cycles so that the fairness bound is reached; the bench
// fails if it is not (GntFair would then be vacuous). Verdict from the simulator's count of
// failed assertions.
module tb #(
    parameter int unsigned NumReq    = 4,
    parameter int unsigned NumLevels = 1,
    parameter int unsigned Cycles    = 20000
);
  import ori_tb_util_pkg::*;

  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);
  localparam int unsigned WaitW = $clog2(NumReq + 1);
  localparam realtime ClkPeriod = 2ns;

  logic                                clk;
  logic                                rst_n;
  logic        [NumReq-1:0]            req;
  logic        [NumReq-1:0][PrioW-1:0] prio;
  logic                                update;
  logic        [NumReq-1:0]            gnt;
  logic        [  IdxW-1:0]            gnt_idx;
  logic                                gnt_valid;
  logic        [ WaitW-1:0]            max_wait;
  int unsigned                         errors;
  int unsigned                         used_grants;
  int unsigned                         mixed_levels;

  ori_rr_arb_fv #(
      .NumReq   (NumReq),
      .NumLevels(NumLevels)
  ) u_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .prio_i     (prio),
      .update_i   (update),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid),
      .max_wait_o (max_wait)
  );

  // Requests of at least two levels (prio_i above the top level counts as the top level).
  function automatic bit mixed(logic [NumReq-1:0] r, logic [NumReq-1:0][PrioW-1:0] p);
    int lo;
    int hi;
    lo = NumLevels;
    hi = -1;
    for (int i = 0; i < NumReq; i++) begin
      if (r[i]) begin
        int l;
        l  = (32'(p[i]) > NumLevels - 1) ? NumLevels - 1 : 32'(p[i]);
        lo = (l < lo) ? l : lo;
        hi = (l > hi) ? l : hi;
      end
    end
    return hi > lo;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial ori_tb_watchdog(ClkPeriod * (Cycles + 1000));

  initial begin
    errors       = 0;
    used_grants  = 0;
    mixed_levels = 0;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_n        = 1'b1;
    rst_n <= #100ps 1'b0;
    req    = '0;
    prio   = '0;
    update = 1'b0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 4) rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      if (rst_n && update && gnt_valid) used_grants++;
      if (rst_n && mixed(req, prio)) mixed_levels++;
      #(ClkPeriod / 4);
      // Reset under traffic, asserted and released away from the clock edge.
      rst_n = ($urandom_range(999) != 0);
      // Each request toggles with probability 1/8, so requests are held for runs of cycles.
      for (int i = 0; i < NumReq; i++) begin
        if ($urandom_range(7) == 0) req[i] = ~req[i];
        if ($urandom_range(15) == 0) prio[i] = PrioW'($urandom());
      end
      update = ($urandom_range(3) != 0);
    end
    $display("used grants %0d, cycles with requests of two levels %0d", used_grants, mixed_levels);
    if (NumLevels == 1) begin
      $display("largest fairness count %0d (bound %0d)", max_wait, NumReq - 1);
    end
    if (NumLevels > 1 && mixed_levels < Cycles / 10) begin
      $error("too few cycles with requests of two levels: %0d", mixed_levels);
      errors++;
    end
    if (NumLevels == 1 && 32'(max_wait) != NumReq - 1) begin
      $error("fairness bound %0d never reached; largest count %0d", NumReq - 1, max_wait);
      errors++;
    end
    if (used_grants < Cycles / 4) begin
      $error("too few used grants: %0d", used_grants);
      errors++;
    end
    ori_tb_finish(errors);
  end

endmodule
