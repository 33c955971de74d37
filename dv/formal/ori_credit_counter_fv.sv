// ori_credit_counter_fv: SymbiYosys harness of ori_credit_counter. The properties are stated
// from the specification (common cells document, "ori_credit_counter") against a count model
// kept here. Assumptions (the rules of the credit loop): a reset in the first cycle, no consume
// without avail_o, no credit return while all credits are home.
//   CountMatchesModel  count_o equals the model: Depth after reset, minus one per consume,
//                      plus one per return, unchanged on both or neither;
//   CountInRange       count_o never above Depth;
//   AvailDecode        avail_o exactly when count > 0 or return_i (zero bubble);
//   FullDecode         full_o exactly when count == Depth.
// Immediate assertions only, as Yosys read_slang takes them; ori_credit_counter_sva_chk states
// the same properties as concurrent assertions for simulation.
module ori_credit_counter_fv #(
    parameter int unsigned Depth = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic consume_i,
    input logic return_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  logic              avail;
  logic              full;
  logic [CountW-1:0] count;

  ori_credit_counter #(
      .Depth(Depth)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .consume_i,
      .return_i,
      .avail_o(avail),
      .full_o (full),
      .count_o(count)
  );

`ifdef FORMAL
  // Reset in the first cycle: init_q is the harness's only register with an initial value
  // (the formal initial state), hence the lint waiver.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_comb if (init_q) assume (!rst_ni);

  // Credit loop rules of the sender and the receiver.
  always_comb begin
    if (rst_ni) begin
      NoConsumeWithoutAvail : assume (!consume_i || avail);
      NoReturnWhenFull : assume (!return_i || !full);
    end
  end

  // Count model, with one spare bit so that an overflow or underflow would be visible.
  logic [CountW:0] model_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= (CountW + 1)'(Depth);
    end else if (consume_i && !return_i) begin
      model_q <= model_q - 1'b1;
    end else if (return_i && !consume_i) begin
      model_q <= model_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      CountMatchesModel : assert ({1'b0, count} == model_q);
      CountInRange : assert (count <= FullCount);
      AvailDecode : assert (avail == (count != '0 || return_i));
      FullDecode : assert (full == (count == FullCount));
    end
  end
`endif

endmodule
