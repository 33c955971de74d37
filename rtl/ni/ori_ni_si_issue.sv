// ori_ni_si_issue: issue of AR, AW and W on the AXI manager port of the subordinate interface,
// with the outstanding limits of Cfg.si_outstanding reads and writes.
// Reads: the AR queue (two entries) issues while fewer than si_outstanding reads are
// outstanding; a read is outstanding from its AR handshake to its last R beat (r_last_i).
// Writes: a write slot is taken when its W packet is matched (wr_match_i) and freed when its B
// is retired (wr_done_i); slot_avail_o also reserves room in the AW queue for the AW that the
// pending-write store delivers one cycle after the match. AWs leave in match order, and the W
// beats in the same order through a W queue of a whole burst and two beats (w_free_o: free
// entries; the W unpacker takes a burst only when all of its beats fit), so W data follow their
// AW as AXI4 requires. W beats do not wait for the AW handshake (a subordinate may take W first).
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
    localparam int unsigned   WFreeW    = $clog2(WQDepth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // AR from the request unpacker
    input  logic                  ar_valid_i,
    output logic                  ar_ready_o,
    input  src_req_t              ar_i,
    // AW popped from the pending-write store (never refused)
    input  logic                  aw_valid_i,
    input  src_req_t              aw_i,
    // Write slots
    input  logic                  wr_match_i,
    output logic                  slot_avail_o,
    input  logic                  wr_done_i,
    // W beats from the W unpacker
    input  logic                  beat_valid_i,
    output logic                  beat_ready_o,
    input  w_beat_t               beat_i,
    // Free entries of the W queue
    output logic     [WFreeW-1:0] w_free_o,
    // Last W beat accepted by the subordinate
    output logic                  w_last_o,
    output logic                  w_err_o,
    // Last R beat accepted by the R buffer
    input  logic                  r_last_i,
    // AXI manager port: AW, W and AR (b_ready and r_ready are driven elsewhere)
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned MaxOut = Cfg.si_outstanding;
  localparam int unsigned CntW = $clog2(MaxOut + 1);
  localparam int unsigned ArQDepth = 2;
  localparam int unsigned AwQDepth = 4;
  localparam int unsigned AwQLevelW = $clog2(AwQDepth + 1);
  localparam logic [CntW-1:0] MaxCnt = CntW'(MaxOut);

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
    return ax;
  endfunction

  logic                              arq_valid;
  logic                              arq_ready;
  src_req_t                          arq_data;
  logic                              awq_wr_ready;
  logic                              awq_valid;
  logic                              awq_ready;
  src_req_t                          awq_data;
  logic     [         AwQLevelW-1:0] awq_level;
  logic                              awq_push;
  src_req_t                          aw_front;
  logic                              wq_valid;
  logic                              wq_ready;
  w_beat_t                           wq_data;
  logic                              ar_fire;
  logic                              w_fire;
  logic     [              CntW-1:0] rd_cnt_d;
  logic     [              CntW-1:0] rd_cnt_q;
  logic     [              CntW-1:0] wr_cnt_d;
  logic     [              CntW-1:0] wr_cnt_q;
  logic                              aw_pending_q;  // an AW is on its way from the store

  // ------------------------------------------------------------------------------------------
  // Queues
  // ------------------------------------------------------------------------------------------
  logic     [$clog2(ArQDepth+1)-1:0] unused_ar_queue_level;

  ori_fifo #(
      .Depth (ArQDepth),
      .data_t(src_req_t)
  ) u_ar_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(ar_valid_i),
      .wr_ready_o(ar_ready_o),
      .wr_data_i (ar_i),
      .rd_valid_o(arq_valid),
      .rd_ready_i(arq_ready),
      .rd_data_o (arq_data),
      .level_o   (unused_ar_queue_level)
  );

  ori_fifo #(
      .Depth (AwQDepth),
      .data_t(src_req_t)
  ) u_aw_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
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
      .clr_i     (1'b0),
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
    axi_req_o.aw_valid = awq_valid || aw_valid_i;
    axi_req_o.aw       = ax_from_req(aw_front);
    // W
    axi_req_o.w_valid  = wq_valid;
    axi_req_o.w.data   = wq_data.data;
    axi_req_o.w.strb   = wq_data.strb;
    axi_req_o.w.last   = wq_data.last;
    axi_req_o.w.user   = wq_data.user;
    // AR: held back at the read limit
    axi_req_o.ar_valid = arq_valid && (rd_cnt_q != MaxCnt);
    axi_req_o.ar       = ax_from_req(arq_data);
  end

  // AW queue bypass: an AW that finds the queue empty is offered at once, so it reaches the
  // subordinate one cycle before the first W beat of its burst (a subordinate that raises
  // WREADY only after taking the AW then streams without a bubble between bursts). It enters
  // the queue only when it is not taken in that cycle.
  assign aw_front = awq_valid ? awq_data : aw_i;
  assign awq_push = aw_valid_i && !(!awq_valid && axi_rsp_i.aw_ready);
  assign awq_ready = axi_rsp_i.aw_ready;
  assign wq_ready = axi_rsp_i.w_ready;
  assign arq_ready = axi_rsp_i.ar_ready && (rd_cnt_q != MaxCnt);
  assign ar_fire = arq_valid && arq_ready;
  assign w_fire = wq_valid && wq_ready;
  assign w_last_o = w_fire && wq_data.last;
  assign w_err_o = wq_data.err;
  assign w_free_o = WFreeW'(WQDepth) - w_queue_level;

  // ------------------------------------------------------------------------------------------
  // Outstanding counts. A write slot is free when fewer than MaxOut writes are matched and
  // not yet answered, and the AW queue has room for this AW besides the one still coming.
  // ------------------------------------------------------------------------------------------
  assign slot_avail_o = (wr_cnt_q != MaxCnt) &&
      (awq_level + AwQLevelW'(aw_pending_q) < AwQLevelW'(AwQDepth));

  always_comb begin : cnt_next
    rd_cnt_d = rd_cnt_q;
    wr_cnt_d = wr_cnt_q;
    if (ar_fire && !r_last_i) rd_cnt_d = rd_cnt_q + 1'b1;
    if (r_last_i && !ar_fire) rd_cnt_d = rd_cnt_q - 1'b1;
    if (wr_match_i && !wr_done_i) wr_cnt_d = wr_cnt_q + 1'b1;
    if (wr_done_i && !wr_match_i) wr_cnt_d = wr_cnt_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
    if (!rst_ni) begin
      rd_cnt_q     <= '0;
      wr_cnt_q     <= '0;
      aw_pending_q <= 1'b0;
    end else begin
      rd_cnt_q     <= rd_cnt_d;
      wr_cnt_q     <= wr_cnt_d;
      aw_pending_q <= wr_match_i;
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.b, axi_rsp_i.b_valid, axi_rsp_i.r, axi_rsp_i.r_valid};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AwQueueHasRoom, awq_push |-> awq_wr_ready, clk_i, rst_ni)
  `ORI_ASSERT(AwValidStable, (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> axi_req_o.aw_valid,
              clk_i, rst_ni)
  `ORI_ASSERT(AwFollowsMatch, aw_valid_i |-> aw_pending_q, clk_i, rst_ni)
  `ORI_ASSERT(MatchNeedsSlot, wr_match_i |-> slot_avail_o, clk_i, rst_ni)
  `ORI_ASSERT(RdCntInRange, rd_cnt_q <= MaxCnt, clk_i, rst_ni)
  `ORI_ASSERT(WrCntInRange, wr_cnt_q <= MaxCnt, clk_i, rst_ni)
  `ORI_ASSERT(NoRLastWithoutRead, r_last_i |-> (rd_cnt_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(NoDoneWithoutWrite, wr_done_i |-> (wr_cnt_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(ArValidStable, (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> axi_req_o.ar_valid,
              clk_i, rst_ni)

endmodule
