// ori_ni_si_issue: AR, AW and W queues toward the subordinate on the AXI manager port of the
// subordinate interface. Only transactions that go to the subordinate enter them (the read and
// write trackers and the W unpacker decide); all three queues are flushed, and their valids
// held low, while the fence is up (flush_i).
// AR: a two-entry queue (ar_valid_i / ar_ready_o from the read tracker). AW: the AW that the
// pending-write store delivers one cycle after its pairing (aw_valid_i, never refused: room
// was reserved with aq_reserve_i at the pairing, aq_avail_o), in a four-entry queue that an AW
// finding it empty bypasses. W: beats from the W unpacker in pairing order through a queue of
// a whole burst and two beats (w_free_o: free entries; the W unpacker takes a burst only when
// all of its beats fit), so W data follow their AW as AXI4 requires. W beats do not wait for
// the AW handshake (a subordinate may take W first).
// ID = {source, tag}, zero-extended to Cfg.axi_id_w; AxREGION 0.
// Latency: AR and W one cycle through their queues (register outputs); an AW that finds its
// queue empty is offered in the cycle it arrives from the store (bypass), else from the queue.
// w_last_o pulses with the handshake of a burst's last beat, w_err_o is its error flag.
`include "ori_assert.svh"

module ori_ni_si_issue #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           axi_req_t = logic,
    parameter  type           axi_rsp_t = logic,
    parameter  type           src_req_t = logic,
    parameter  type           w_beat_t  = logic,
    // W queue entries: one whole burst plus the two beats of the previous one that may still be
    // queued when the next head arrives behind a zero-wait subordinate, so bursts stream
    // without a bubble
    parameter  int unsigned   WQDepth   = ori_pkg::MaxBurstBeats + 2,
    // AXI5: AxADDRCHK, WPOISON and WDATACHK as carried with the request and the beat (else 0)
    parameter  bit            Axi5      = 1'b0,
    localparam int unsigned   WFreeW    = $clog2(WQDepth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // AR from the request unpacker
    input  logic                  ar_valid_i,
    output logic                  ar_ready_o,
    input  src_req_t              ar_i,
    // AW consumed from the pending-write store (never refused), AW queue room
    input  logic                  aw_valid_i,
    input  src_req_t              aw_i,
    input  logic                  aq_reserve_i,
    output logic                  aq_avail_o,
    // Fence: flush the queues, valids low
    input  logic                  flush_i,
    // W beats from the W unpacker
    input  logic                  beat_valid_i,
    output logic                  beat_ready_o,
    input  w_beat_t               beat_i,
    // Free entries of the W queue
    output logic     [WFreeW-1:0] w_free_o,
    // Last W beat accepted by the subordinate
    output logic                  w_last_o,
    output logic                  w_err_o,
    // All queues empty (quiesce acknowledge, idle)
    output logic                  empty_o,
    // AXI manager port: AW, W and AR (b_ready and r_ready are driven elsewhere)
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned ArQDepth = 2;
  localparam int unsigned AwQDepth = 4;
  localparam int unsigned AwQLevelW = $clog2(AwQDepth + 1);
  localparam int unsigned ArQLevelW = $clog2(ArQDepth + 1);

  typedef type (axi_req_o.aw) ax_chan_t;

  `ORI_ASSERT_INIT(IdFitsSourceTag, NodeW + TagW <= IdW)
  `ORI_ASSERT_INIT(WQueueHoldsBurst, WQDepth >= ori_pkg::MaxBurstBeats)
  // The AXI bundle declares AW and AR with the same fields in the same order (ori_axi_typedef).
  `ORI_ASSERT_INIT(AwArSameLayout, $bits(axi_req_o.aw) == $bits(axi_req_o.ar))

  // AXI address channel of a request: ID = {source, tag}, AxREGION 0, the rest as carried.
  function automatic ax_chan_t ax_from_req(input src_req_t r);
    ax_chan_t ax;
    ax       = '0;
    ax.id    = IdW'({r.src, r.req.tag});
    ax.addr  = r.req.addr;
    ax.len   = r.req.len;
    ax.size  = r.req.size;
    ax.burst = r.req.burst;
    ax.lock  = r.req.lock;
    ax.cache = r.req.cache;
    ax.prot  = r.req.prot;
    ax.qos   = r.req.qos;
    ax.user  = r.req.user;
    // Generated at the request unpacker from the checked request (AXI5).
    if (Axi5) ax.addrchk = r.addrchk;
    return ax;
  endfunction

  logic                     arq_valid;
  logic                     arq_ready;
  src_req_t                 arq_data;
  logic                     awq_wr_ready;
  logic                     awq_valid;
  logic                     awq_ready;
  src_req_t                 awq_data;
  logic     [AwQLevelW-1:0] awq_level;
  logic                     awq_push;
  src_req_t                 aw_front;
  logic                     wq_valid;
  logic                     wq_ready;
  w_beat_t                  wq_data;
  logic                     w_fire;
  logic                     aw_pending_q;  // an AW is on its way from the store
  logic                     aw_take;  // an arriving AW goes to the subordinate

  // ------------------------------------------------------------------------------------------
  // Queues
  // ------------------------------------------------------------------------------------------
  logic     [ArQLevelW-1:0] ar_queue_level;

  ori_fifo #(
      .Depth (ArQDepth),
      .data_t(src_req_t)
  ) u_ar_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (flush_i),
      .wr_valid_i(ar_valid_i),
      .wr_ready_o(ar_ready_o),
      .wr_data_i (ar_i),
      .rd_valid_o(arq_valid),
      .rd_ready_i(arq_ready),
      .rd_data_o (arq_data),
      .level_o   (ar_queue_level)
  );

  ori_fifo #(
      .Depth (AwQDepth),
      .data_t(src_req_t)
  ) u_aw_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (flush_i),
      .wr_valid_i(awq_push),
      .wr_ready_o(awq_wr_ready),
      .wr_data_i (aw_i),
      .rd_valid_o(awq_valid),
      .rd_ready_i(awq_ready),
      .rd_data_o (awq_data),
      .level_o   (awq_level)
  );

  logic [$clog2(WQDepth+1)-1:0] w_queue_level;

  ori_fifo #(
      .Depth (WQDepth),
      .data_t(w_beat_t)
  ) u_w_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (flush_i),
      .wr_valid_i(beat_valid_i),
      .wr_ready_o(beat_ready_o),
      .wr_data_i (beat_i),
      .rd_valid_o(wq_valid),
      .rd_ready_i(wq_ready),
      .rd_data_o (wq_data),
      .level_o   (w_queue_level)
  );

  // ------------------------------------------------------------------------------------------
  // AXI request channels
  // ------------------------------------------------------------------------------------------
  always_comb begin : axi_req_build
    axi_req_o          = '0;
    // AW
    axi_req_o.aw_valid = (awq_valid || aw_take) && !flush_i;
    axi_req_o.aw       = ax_from_req(aw_front);
    // W
    axi_req_o.w_valid  = wq_valid && !flush_i;
    axi_req_o.w.data   = wq_data.data;
    axi_req_o.w.strb   = wq_data.strb;
    axi_req_o.w.last   = wq_data.last;
    axi_req_o.w.user   = wq_data.user;
    if (Axi5) begin
      axi_req_o.w.poison  = {$bits(axi_req_o.w.poison) {wq_data.poison}};
      axi_req_o.w.datachk = wq_data.chk;
    end
    // AR
    axi_req_o.ar_valid = arq_valid && !flush_i;
    axi_req_o.ar       = ax_from_req(arq_data);
  end

  // AW queue bypass: an AW that finds the queue empty is offered at once, so it reaches the
  // subordinate one cycle before the first W beat of its burst (a subordinate that raises
  // WREADY only after taking the AW then streams without a bubble between bursts). It enters
  // the queue only when it is not taken in that cycle.
  assign aw_take    = aw_valid_i && aw_pending_q;
  assign aw_front   = awq_valid ? awq_data : aw_i;
  assign awq_push   = aw_take && !(!awq_valid && axi_rsp_i.aw_ready);
  assign awq_ready  = axi_rsp_i.aw_ready && !flush_i;
  assign wq_ready   = axi_rsp_i.w_ready && !flush_i;
  assign arq_ready  = axi_rsp_i.ar_ready && !flush_i;
  assign w_fire     = wq_valid && wq_ready;
  assign w_last_o   = w_fire && wq_data.last;
  assign w_err_o    = wq_data.err;
  assign w_free_o   = WFreeW'(WQDepth) - w_queue_level;

  assign empty_o    = !awq_valid && !wq_valid && (ar_queue_level == '0) && !aw_pending_q;

  // ------------------------------------------------------------------------------------------
  // AW queue room: for this AW and the one still on its way from the store.
  // ------------------------------------------------------------------------------------------
  assign aq_avail_o = (awq_level + AwQLevelW'(aw_pending_q) < AwQLevelW'(AwQDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin : pending_reg
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
    end else begin
      aw_pending_q <= aq_reserve_i;
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.b, axi_rsp_i.b_valid, axi_rsp_i.r, axi_rsp_i.r_valid};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // The AW queue is flushed only with the fence, when no reserved AW is lost: a reserved AW
  // arriving under the flush is dropped with it.
  `ORI_ASSERT(AwQueueHasRoom, (awq_push && !flush_i) |-> awq_wr_ready, clk_i, rst_ni)
  `ORI_ASSERT(
      AwValidStable,
      (axi_req_o.aw_valid && !axi_rsp_i.aw_ready && !flush_i) |=> (axi_req_o.aw_valid || flush_i),
      clk_i, rst_ni)
  `ORI_ASSERT(ReserveHasRoom, aq_reserve_i |-> aq_avail_o, clk_i, rst_ni)
  `ORI_ASSERT(
      ArValidStable,
      (axi_req_o.ar_valid && !axi_rsp_i.ar_ready && !flush_i) |=> (axi_req_o.ar_valid || flush_i),
      clk_i, rst_ni)
  `ORI_ASSERT(
      WValidStable,
      (axi_req_o.w_valid && !axi_rsp_i.w_ready && !flush_i) |=> (axi_req_o.w_valid || flush_i),
      clk_i, rst_ni)

endmodule
