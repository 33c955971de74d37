// ori_cnt_acc: one 32-bit saturating accumulator of the counter node (register document,
// "Counter node"): an event counter (IncW = 1) or a latency sum (IncW = ori_pkg::LatW).
// add_i adds inc_i this cycle. The carry-out of the add goes to a saturation flag instead of
// selecting the all-ones value, so the accumulator loop is one add and the clear multiplexer;
// cnt_o = acc | {saturated}, all ones from the add that carries past 0xFFFFFFFF until a clear.
// clr_i zeroes the accumulator and the flag; an add in the clear cycle counts from zero.
// Latency: an add in cycle t is in cnt_o from cycle t+1. No handshake.
`include "ori_assert.svh"

module ori_cnt_acc #(
    parameter  int unsigned IncW = 1,
    localparam int unsigned CntW = ori_rel_pkg::CntValW
) (
    // Clock and reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Clear (CNT_CTRL.clear, registered), add this cycle, amount
    input  logic            clr_i,
    input  logic            add_i,
    input  logic [IncW-1:0] inc_i,
    // Counter value, saturated at all ones
    output logic [CntW-1:0] cnt_o
);

  `ORI_ASSERT_INIT(IncFits, (IncW >= 1) && (IncW < CntW))

  logic [CntW-1:0] acc_q;
  logic [CntW-1:0] acc_d;
  logic            acc_en;
  logic            sat_q;
  logic            sat_d;
  logic [  CntW:0] sum;

  assign sum = {1'b0, acc_q} + (CntW + 1)'(inc_i);

  always_comb begin : acc_next
    acc_en = clr_i || (add_i && !sat_q);
    acc_d  = sum[CntW-1:0];
    if (clr_i) acc_d = add_i ? CntW'(inc_i) : '0;
  end

  always_comb begin : sat_next
    sat_d = sat_q || (add_i && sum[CntW]);
    if (clr_i) sat_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : acc_reg
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (acc_en) begin
      acc_q <= acc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sat_reg
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= sat_d;
    end
  end

  assign cnt_o = acc_q | {CntW{sat_q}};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(SaturatedHolds, sat_q && !clr_i |=> sat_q && $stable(cnt_o), clk_i, rst_ni)
  `ORI_ASSERT(NeverDecreases, !clr_i |=> cnt_o >= $past(cnt_o), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(AddKnown, add_i, clk_i, rst_ni)

endmodule
