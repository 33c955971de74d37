// ori_ni_gate: clock gate of one network interface and its NI flit port (integration guide,
// "Clock gating"). One ori_tech_clkgate. Enable: an arrival (wake_i: an AXI valid from the
// clock crossing, a flit or a credit on the Local link or, with the link layer, a changed link
// word, a node register access, an armed injection, a fence clear), a quiesce request that
// differs from its acknowledge, the
// hysteresis count, or clkgate_en_i = 0; always on in scan (test enable). The hysteresis is
// reloaded in every cycle with an arrival, a quiesce change or state held in the NI or the flit
// port (not idle), and counts HystCycles cycles down after the last, so that one-cycle event
// registers of the last active cycle clear before the clock stops.
// Timing: every enable term is a flop output or a short function of flop outputs: wake_i of
// registers of the crossing, the link and the node, qreq_i and qack_i of synchronizer and
// acknowledge registers, the count of its own register. The idle terms, deep in the NI, only
// reach the count's D input. They need no faster path: the NI and the flit port leave idle only
// through an arrival, which loads the count, so whenever they hold state the count is nonzero
// (assertion BusyCovered). A wake-up costs no cycle: the enable settles early in the cycle,
// before the gate's latch closes at the rising edge, so the edge that captures the first
// arriving flit or beat is not suppressed.
`include "ori_assert.svh"

module ori_ni_gate #(
    parameter int unsigned HystCycles = 4
) (
    // Ungated NoC clock and reset
    input  logic clk_i,
    input  logic rst_ni,
    // State of the NI and its flit port
    input  logic ni_idle_i,
    input  logic port_idle_i,
    // Arrivals, from registers of the neighbours: an AXI valid from the crossing, a flit or a
    // credit on the Local link (with the link layer a changed link word), a node register
    // access, an armed injection, a fence clear
    input  logic wake_i,
    // Quiesce request and acknowledge of the NI
    input  logic qreq_i,
    input  logic qack_i,
    // Control and test
    input  logic clkgate_en_i,
    input  logic scan_mode_i,
    input  logic scan_en_i,
    // Gated clock of the NI and its flit port
    output logic clk_o
);

  localparam int unsigned HystW = $clog2(HystCycles + 1);

  `ORI_ASSERT_INIT(HystRange, HystCycles >= 2 && HystCycles <= 15)

  logic             arrive;
  logic             activity;
  logic [HystW-1:0] hyst_q;
  logic [HystW-1:0] hyst_d;
  logic             hyst_on;
  logic             gate_en;

  // Enable terms from registers; the idle terms only load the count.
  assign arrive   = wake_i || (qreq_i != qack_i);
  assign activity = arrive || !ni_idle_i || !port_idle_i;

  // Hysteresis: reloaded by activity, counts down to zero after it.
  always_comb begin : hyst_next
    hyst_d = hyst_q;
    if (activity) begin
      hyst_d = HystW'(HystCycles);
    end else if (hyst_q != '0) begin
      hyst_d = hyst_q - HystW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : hyst_reg
    if (!rst_ni) begin
      hyst_q <= HystW'(HystCycles);
    end else begin
      hyst_q <= hyst_d;
    end
  end

  assign hyst_on = (hyst_q != '0);
  assign gate_en = arrive || hyst_on || !clkgate_en_i;

  ori_tech_clkgate u_clkgate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(scan_mode_i || scan_en_i),
      .clk_o    (clk_o)
  );

  `ORI_ASSERT(HystBound, hyst_q <= HystW'(HystCycles), clk_i, rst_ni)
  // State held in the NI or the flit port always finds the clock enabled without the idle terms.
  `ORI_ASSERT(BusyCovered, (!ni_idle_i || !port_idle_i) |-> (hyst_on || arrive), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(EnableKnown, gate_en, clk_i, rst_ni)

endmodule
