// ori_ni_mi_events: event pulses of the manager interface (ori_pkg::ni_evt_t). Up to three
// sources of one kind fire in one cycle (discard: VC0 unpacker, stray heads on VC1 and VC2;
// protocol error: issue stage and W packer; address check: AW and AR queues); the surplus is
// kept in a pending count per kind and pulsed in the following cycles, one per cycle, so every
// event reaches the counters.
// A pending count saturates at PendMax: events beyond it in a burst of more than PendMax
// cycles with two or more sources are lost (sustained stray traffic only).
// Latency: a single event pulses in its own cycle (combinational); pending ones one per cycle.
`include "ori_assert.svh"

module ori_ni_mi_events #(
    parameter bit Axi5 = 1'b0  // AXI5 data and address check events (else tied 0, no state)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Sources
    input  logic                   timeout_i,       // timeout unit
    input  logic                   lost_i,          // timeout unit: loss answered
    input  logic                   late_drop_i,     // VC0 unpacker
    input  logic                   issue_proto_i,   // issue stage: illegal burst
    input  logic                   w_proto_i,       // W packer: WLAST mismatch
    input  logic                   issue_decerr_i,  // issue stage: decode miss
    input  logic                   poison_i,        // VC0 unpacker
    input  logic                   rsp_discard_i,   // VC0 unpacker
    input  logic             [1:0] stray_head_i,    // VC1 and VC2: a head toward an MI
    input  logic                   data_chk_i,      // W buffer intake: WDATACHK failed
    input  logic             [1:0] addr_chk_i,      // AW and AR queues: AxADDRCHK failed
    // Pulses
    output ori_pkg::ni_evt_t       evt_o,
    // Status
    output logic                   idle_o           // no event pending
);

  localparam int unsigned NumEvt = $bits(ori_pkg::ni_evt_t);
  localparam int unsigned SrcW = 2;  // up to three sources of one kind per cycle
  localparam int unsigned PendW = 4;
  localparam logic [PendW-1:0] PendMax = '1;
  // ni_evt_t bit positions, least significant first.
  localparam int unsigned EvtDiscard = 0;
  localparam int unsigned EvtPoison = 1;
  localparam int unsigned EvtDecerr = 2;
  localparam int unsigned EvtProto = 3;
  localparam int unsigned EvtLateDrop = 4;
  localparam int unsigned EvtTimeout = 5;
  localparam int unsigned EvtLostRsp = 6;
  localparam int unsigned EvtSubTimeout = 7;
  localparam int unsigned EvtDataChk = 8;
  localparam int unsigned EvtAddrChk = 9;

  `ORI_ASSERT_INIT(EvtLayout, NumEvt == EvtAddrChk + 1)

  logic             [NumEvt-1:0][ SrcW-1:0] src;
  logic             [NumEvt-1:0][PendW-1:0] pend_q;
  logic             [NumEvt-1:0][PendW-1:0] pend_d;
  logic             [NumEvt-1:0]            out;
  ori_pkg::ni_evt_t                         evt;

  always_comb begin : event_sources
    src[EvtAddrChk]    = SrcW'(addr_chk_i[0]) + SrcW'(addr_chk_i[1]);
    src[EvtDataChk]    = SrcW'(data_chk_i);
    src[EvtSubTimeout] = '0;  // an SI event
    src[EvtLostRsp]    = SrcW'(lost_i);
    src[EvtTimeout]    = SrcW'(timeout_i);
    src[EvtLateDrop]   = SrcW'(late_drop_i);
    src[EvtProto]      = SrcW'(issue_proto_i) + SrcW'(w_proto_i);
    src[EvtDecerr]     = SrcW'(issue_decerr_i);
    src[EvtPoison]     = SrcW'(poison_i);
    src[EvtDiscard]    = SrcW'(rsp_discard_i) + SrcW'(stray_head_i[0]) + SrcW'(stray_head_i[1]);
  end

  // One pulse per cycle per kind; the rest is added to the count, saturating at PendMax.
  always_comb begin : event_pending
    logic [PendW:0] sum;
    for (int unsigned k = 0; k < NumEvt; k++) begin
      out[k]    = (pend_q[k] != '0) || (src[k] != '0);
      sum       = (PendW + 1)'(pend_q[k]) + (PendW + 1)'(src[k]) - (PendW + 1)'(out[k]);
      pend_d[k] = (sum > (PendW + 1)'(PendMax)) ? PendMax : sum[PendW-1:0];
    end
  end

  // Kinds without a source at this MI keep no pending count: the AXI5 kinds without Axi5.
  localparam logic [NumEvt-1:0] EvtKeep = Axi5 ? '1 : NumEvt'((1 << EvtDataChk) - 1);

  for (genvar k = 0; k < NumEvt; k++) begin : g_pend
    if (EvtKeep[k]) begin : g_reg
      always_ff @(posedge clk_i or negedge rst_ni) begin : event_reg
        if (!rst_ni) begin
          pend_q[k] <= '0;
        end else begin
          pend_q[k] <= pend_d[k];
        end
      end
    end else begin : g_none
      assign pend_q[k] = '0;

      logic unused_pend;
      assign unused_pend = ^pend_d[k];
    end
  end

  always_comb begin : event_out
    evt            = '0;
    evt.addr_chk   = out[EvtAddrChk];
    evt.data_chk   = out[EvtDataChk];
    evt.lost_rsp   = out[EvtLostRsp];
    evt.timeout    = out[EvtTimeout];
    evt.late_drop  = out[EvtLateDrop];
    evt.proto_err  = out[EvtProto];
    evt.decerr     = out[EvtDecerr];
    evt.poison_rsp = out[EvtPoison];
    evt.discard    = out[EvtDiscard];
  end

  assign evt_o  = evt;
  assign idle_o = (pend_q == '0);

  // A pending count never wraps: at PendMax with two sources it stays at PendMax.
  for (genvar k = 0; k < NumEvt; k++) begin : g_evt_check
    `ORI_ASSERT(PendingSaturates,
                ((pend_q[k] == PendMax) && (src[k] >= SrcW'(2))) |=> (pend_q[k] == PendMax), clk_i,
                rst_ni)
    `ORI_ASSERT(PulseWhenPending, (pend_q[k] != '0) |-> out[k], clk_i, rst_ni)
  end

endmodule
