// ori_ni_si_ctrl: fence, quiesce, status and event pulses of the subordinate interface.
// Fence: set by a timer expiry of either tracker (sub_timeout pulses once, on the set), cleared
// by fence_clear_i; an expiry while fenced is ignored (no timer runs then).
// Quiesce, four-phase: quiesce_req_i is registered (req_q); the acknowledge rises once req_q is
// high and nothing is held for the subordinate (held_i low, queues toward it empty) and falls
// with req_q. blocked_o = req_q | ack_q | fenced_q: a transaction accepted while it is high is
// answered by the SI.
// Events: discard (up to four sources a cycle) and fenced_rsp (up to two) are pulsed one per
// cycle from saturating pending counts; poison_rsp has one source. evt_o and stat_o are
// registers.
// Latency: quiesce_req_i in t -> blocked_o in t+1, quiesce_ack_o at the earliest in t+2; an
// expiry in t -> fenced_o in t+1, evt_o.sub_timeout in t+2.
`include "ori_assert.svh"

module ori_ni_si_ctrl (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Quiesce handshake and fence clear
    input  logic                    quiesce_req_i,
    output logic                    quiesce_ack_o,
    input  logic                    fence_clear_i,
    // From the trackers and queues
    input  logic                    expire_i,        // a timer expired
    input  logic                    held_i,          // a transaction is held for the subordinate
    input  logic                    queues_empty_i,  // AW, W and AR queues empty
    input  logic              [1:0] answer_i,        // SI answers ended (B, R)
    // Event sources
    input  logic              [3:0] discard_i,
    input  logic                    poison_rsp_i,
    input  logic                    data_chk_i,      // AXI5: an R beat failed its RDATACHK
    // State
    output logic                    blocked_o,
    output logic                    fenced_o,
    output ori_pkg::ni_stat_t       stat_o,
    output ori_pkg::ni_evt_t        evt_o,
    // Nothing pending here (for idle_o)
    output logic                    idle_o
);

  localparam int unsigned PendW = 4;
  localparam logic [PendW-1:0] PendMax = '1;

  logic                          req_q;
  logic                          ack_d;
  logic                          ack_q;
  logic                          fenced_d;
  logic                          fenced_q;
  logic                          fence_set;
  logic              [PendW-1:0] disc_pend_d;
  logic              [PendW-1:0] disc_pend_q;
  logic              [  PendW:0] disc_sum;
  logic              [PendW-1:0] ans_pend_d;
  logic              [PendW-1:0] ans_pend_q;
  logic              [  PendW:0] ans_sum;
  ori_pkg::ni_evt_t              evt_d;
  ori_pkg::ni_evt_t              evt_q;
  ori_pkg::ni_stat_t             stat_d;
  ori_pkg::ni_stat_t             stat_q;

  // ------------------------------------------------------------------------------------------
  // Fence and quiesce
  // ------------------------------------------------------------------------------------------
  assign fence_set = expire_i && !fenced_q;
  assign fenced_d  = fenced_q ? !fence_clear_i : expire_i;
  assign ack_d     = req_q && (ack_q || (!held_i && queues_empty_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      req_q    <= 1'b0;
      ack_q    <= 1'b0;
      fenced_q <= 1'b0;
    end else begin
      req_q    <= quiesce_req_i;
      ack_q    <= ack_d;
      fenced_q <= fenced_d;
    end
  end

  assign blocked_o     = req_q || ack_q || fenced_q;
  assign fenced_o      = fenced_q;
  assign quiesce_ack_o = ack_q;

  // ------------------------------------------------------------------------------------------
  // Pending counts: one pulse per cycle, the rest later; saturating at PendMax.
  // ------------------------------------------------------------------------------------------
  always_comb begin : pend_next
    disc_sum = (PendW + 1)'(disc_pend_q) + (PendW + 1)'(discard_i[0]) +
        (PendW + 1)'(discard_i[1]) + (PendW + 1)'(discard_i[2]) + (PendW + 1)'(discard_i[3]);
    disc_pend_d = disc_pend_q;
    if (disc_sum > (PendW + 1)'(PendMax)) begin
      disc_pend_d = PendMax;
    end else if (disc_sum != '0) begin
      disc_pend_d = PendW'(disc_sum - 1'b1);
    end
    ans_sum    = (PendW + 1)'(ans_pend_q) + (PendW + 1)'(answer_i[0]) + (PendW + 1)'(answer_i[1]);
    ans_pend_d = ans_pend_q;
    if (ans_sum > (PendW + 1)'(PendMax)) begin
      ans_pend_d = PendMax;
    end else if (ans_sum != '0) begin
      ans_pend_d = PendW'(ans_sum - 1'b1);
    end
  end

  always_comb begin : out_build
    evt_d              = '0;
    evt_d.discard      = (disc_sum != '0);
    evt_d.poison_rsp   = poison_rsp_i;
    evt_d.sub_timeout  = fence_set;
    evt_d.data_chk     = data_chk_i;
    stat_d.quiesce_req = req_q;
    stat_d.quiesce_ack = ack_q;
    stat_d.fenced      = fenced_q;
    stat_d.fenced_rsp  = (ans_sum != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_reg
    if (!rst_ni) begin
      evt_q       <= '0;
      stat_q      <= '0;
      disc_pend_q <= '0;
      ans_pend_q  <= '0;
    end else begin
      evt_q       <= evt_d;
      stat_q      <= stat_d;
      disc_pend_q <= disc_pend_d;
      ans_pend_q  <= ans_pend_d;
    end
  end

  assign evt_o = evt_q;
  assign stat_o = stat_q;

  // Nothing to register or pulse, and no input change that needs a clock edge.
  assign idle_o = (disc_pend_q == '0) && (ans_pend_q == '0) && (evt_q == '0) &&
      (stat_q.fenced_rsp == 1'b0) && (stat_d == stat_q) && (req_q == quiesce_req_i) &&
      (ack_q == ack_d) && !fence_clear_i && !expire_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AckOnlyWithReq, ack_q |-> $past(req_q), clk_i, rst_ni)
  `ORI_ASSERT(AckFallsWithReq, (ack_q && !req_q) |=> !ack_q, clk_i, rst_ni)
  `ORI_ASSERT(AckNothingHeld, (ack_q && !$past(ack_q)) |-> $past(!held_i && queues_empty_i), clk_i,
              rst_ni)
  `ORI_ASSERT_KNOWN(EvtKnown, evt_o, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(StatKnown, stat_o, clk_i, rst_ni)

endmodule
