// ori_ni_si_timer: per-entry response timers of the subordinate interface, one per write or
// read entry. Entry e counts timeout_tick_i pulses (saturating) while run_i[e] is high, but
// only ticks that end a tick period in which the subordinate made no progress in the entry's
// direction: a transaction that waits while the subordinate serves others does not age. A
// tick period runs from the cycle of one tick to the cycle before the next; prog_i of a tick's
// own cycle belongs to the period that this tick starts. clr_i[e] (the entry is free) holds
// the count at zero. expired_o[e] is a register: high from the cycle after the count has
// reached limit_i while run_i[e] was high (limit_i = 0: never).
// Timing: prog_i (a handshake at the port, late in the cycle) reaches only the progress flag,
// and clr_i comes from the entry's valid register: neither is on a counter's next-state path.
// Latency: a tick in t makes the count limit in t+1 and expired_o high in t+2, so the limit
// compare is registered and off every handshake path. No handshakes.
`include "ori_assert.svh"

module ori_ni_si_timer #(
    parameter  int unsigned NumEnt   = 16,
    localparam int unsigned TimeoutW = ori_pkg::TimeoutW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Timebase: one-cycle tick and the limit in ticks (0: off)
    input  logic                tick_i,
    input  logic [TimeoutW-1:0] limit_i,
    // A handshake of the subordinate in this direction this cycle
    input  logic                prog_i,
    // Per entry: hold at zero (free), count enable, expiry
    input  logic [  NumEnt-1:0] clr_i,
    input  logic [  NumEnt-1:0] run_i,
    output logic [  NumEnt-1:0] expired_o
);

  `ORI_ASSERT_INIT(EntriesInRange, (NumEnt >= 1) && (NumEnt <= 32))

  logic [NumEnt-1:0][TimeoutW-1:0] cnt_d;
  logic [NumEnt-1:0][TimeoutW-1:0] cnt_q;
  logic [NumEnt-1:0]               expired_d;
  logic [NumEnt-1:0]               expired_q;
  logic                            prog_d;
  logic                            prog_q;  // progress in the current tick period
  logic                            stall_tick;  // a tick that ends a period without progress

  // The progress flag is the only register prog_i reaches: a tick restarts the period with the
  // progress of its own cycle.
  assign stall_tick = tick_i && !prog_q;
  assign prog_d     = tick_i ? prog_i : (prog_q || prog_i);

  always_comb begin : cnt_next
    for (int unsigned e = 0; e < NumEnt; e++) begin
      cnt_d[e] = cnt_q[e];
      if (clr_i[e]) begin
        cnt_d[e] = '0;
      end else if (run_i[e] && stall_tick && (cnt_q[e] != '1)) begin
        cnt_d[e] = cnt_q[e] + 1'b1;
      end
      expired_d[e] = run_i[e] && !clr_i[e] && (limit_i != '0) && (cnt_q[e] >= limit_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
    if (!rst_ni) begin
      cnt_q     <= '0;
      expired_q <= '0;
      prog_q    <= 1'b0;
    end else begin
      cnt_q     <= cnt_d;
      expired_q <= expired_d;
      prog_q    <= prog_d;
    end
  end

  assign expired_o = expired_q;

  `ORI_ASSERT_KNOWN(ExpiredKnown, expired_o, clk_i, rst_ni)
  // A restarted entry is never reported expired in the next cycle.
  `ORI_ASSERT(NoExpiryAfterClr, (clr_i != '0) |=> ((expired_o & $past(clr_i)) == '0), clk_i, rst_ni)

endmodule
