// ori_credit_counter_sva_chk: the properties of ori_credit_counter_fv as concurrent
// assertions, for a simulation bench (dv/tests/formal_sva_credit_counter). The two credit loop
// rules, assumptions in the formal harness, are assertions here, so the bench must keep them.
module ori_credit_counter_sva_chk #(
    parameter  int unsigned Depth  = 6,
    // Derived width, not set by the instance.
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    // Counter ports
    input logic              consume_i,
    input logic              return_i,
    input logic              avail_i,
    input logic              full_i,
    input logic [CountW-1:0] count_i
);

  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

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

  NoConsumeWithoutAvail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i |-> avail_i);
  NoReturnWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_i |-> !full_i);
  CountMatchesModel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, count_i} == model_q);
  CountInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_i <= FullCount);
  AvailDecode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_i == (count_i != '0 || return_i));
  FullDecode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_i == (count_i == FullCount));

endmodule
