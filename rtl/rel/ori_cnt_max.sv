// ori_cnt_max: the largest latency of the counter node's MI completions (register document,
// "Counter node": MI_RD_LAT_MAX, MI_WR_LAT_MAX). add_i counts a completion with latency
// lat_i this cycle; max_o takes lat_i when it is above max_o. clr_i zeroes max_o, or loads
// lat_i when a completion is counted in the clear cycle.
// Latency: a completion in cycle t is in max_o from cycle t+1. No handshake.
`include "ori_assert.svh"

module ori_cnt_max #(
    localparam int unsigned LatW = ori_pkg::LatW
) (
    // Clock and reset
    input  logic            clk_i,
    input  logic            rst_ni,
    // Clear (CNT_CTRL.clear, registered), counted completion, its latency
    input  logic            clr_i,
    input  logic            add_i,
    input  logic [LatW-1:0] lat_i,
    // Largest latency since the last clear
    output logic [LatW-1:0] max_o
);

  logic [LatW-1:0] max_q;
  logic [LatW-1:0] max_d;
  logic            max_en;

  always_comb begin : max_next
    max_en = clr_i || (add_i && (lat_i > max_q));
    max_d  = lat_i;
    if (clr_i && !add_i) max_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : max_reg
    if (!rst_ni) begin
      max_q <= '0;
    end else if (max_en) begin
      max_q <= max_d;
    end
  end

  assign max_o = max_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NeverDecreases, !clr_i |=> max_o >= $past(max_o), clk_i, rst_ni)
  `ORI_ASSERT(AtLeastLatency, add_i |=> max_o >= $past(lat_i), clk_i, rst_ni)

endmodule
