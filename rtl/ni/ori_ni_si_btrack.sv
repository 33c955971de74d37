// ori_ni_si_btrack: write entries and B path of the subordinate interface.
// Cfg.si_outstanding entries {valid, key = {source, tag}, slot, epoch, err, own, older}; the W
// unpacker reserves one at each pairing (reserve_i, avail_o) and the entry is allocated when
// the store delivers the AW one cycle later (lowest free entry). own: the write is answered by
// the SI (alloc_own_i, or the fence up). older: the valid entries of the same key at
// allocation; an entry is the oldest of its key when none of them is still valid.
// Subordinate B: it belongs to the oldest valid entry of its key (AXI4 order of one ID); taken
// when that entry is not own and the B queue has room, and sent with the entry's {slot, epoch}
// (SLVERR when err). It waits while the oldest entry of its key is own (an earlier write is
// still to be answered by the SI). Without an entry, or while fenced, it is taken and dropped.
// SI answers: the lowest valid, own, oldest entry is loaded into an answer register and its B
// SLVERR is pushed in a cycle without a subordinate B; answer_o pulses.
// The W bursts of entries that go to the subordinate leave in allocation order: an order queue
// of entry indices names the entry of each burst; its last beat (w_last_i) records the error.
// Timers: one per entry, running while it is valid and not own, paused in tick periods with
// progress of the subordinate in this direction (prog_i); expire_o raises the fence.
// Latency: B handshake or answer in t -> b_valid_o in t+1 (two-entry B queue).
`include "ori_assert.svh"

module ori_ni_si_btrack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           axi_rsp_t = logic,
    parameter  type           src_req_t = logic,
    parameter  type           b_rsp_t   = logic,
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Reservation at the pairing, allocation when the store delivers the AW
    input  logic                    reserve_i,
    output logic                    avail_o,
    input  logic                    alloc_i,
    input  src_req_t                alloc_aw_i,
    input  logic                    alloc_own_i,
    // Fence
    input  logic                    fenced_i,
    // Last W beat of a burst accepted by the subordinate, in allocation order
    input  logic                    w_last_i,
    input  logic                    w_err_i,
    // AXI B channel
    input  axi_rsp_t                axi_rsp_i,
    output logic                    b_ready_o,
    // B to the response packer
    output logic                    b_valid_o,
    input  logic                    b_ready_i,
    output b_rsp_t                  b_o,
    // Timebase and SI limit
    input  logic                    tick_i,
    input  logic     [TimeoutW-1:0] limit_i,
    // A handshake of the subordinate in this direction (pauses the timers)
    input  logic                    prog_i,
    // Status: a timer expired; an entry is held for the subordinate; an SI answer was sent;
    // nothing held at all
    output logic                    expire_o,
    output logic                    held_o,
    output logic                    answer_o,
    output logic                    idle_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned SlotW = ori_pkg::SlotW;
  localparam int unsigned EpochW = ori_pkg::EpochW;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned KeyW = NodeW + TagW;  // the ID bits the SI drives
  localparam int unsigned NumEnt = Cfg.si_outstanding;
  localparam int unsigned EntW = ori_pkg::clog2_min1(NumEnt);
  localparam int unsigned CntW = $clog2(NumEnt + 1);
  localparam logic [CntW-1:0] MaxCnt = CntW'(NumEnt);

  `ORI_ASSERT_INIT(IdFitsSourceTag, KeyW <= IdW)

  logic   [NumEnt-1:0]             valid_d;
  logic   [NumEnt-1:0]             valid_q;
  logic   [NumEnt-1:0]             own_d;
  logic   [NumEnt-1:0]             own_q;
  logic   [NumEnt-1:0][  KeyW-1:0] key_q;
  logic   [NumEnt-1:0][ SlotW-1:0] slot_q;
  logic   [NumEnt-1:0][EpochW-1:0] epoch_q;
  logic   [NumEnt-1:0]             err_d;
  logic   [NumEnt-1:0]             err_q;
  logic   [NumEnt-1:0][NumEnt-1:0] older_d;
  logic   [NumEnt-1:0][NumEnt-1:0] older_q;
  logic   [NumEnt-1:0]             oldest;
  logic   [  CntW-1:0]             cnt_d;
  logic   [  CntW-1:0]             cnt_q;
  logic   [  KeyW-1:0]             alloc_key;
  logic                            alloc_is_own;
  logic   [NumEnt-1:0]             free_onehot;
  logic   [  EntW-1:0]             free_idx;
  logic   [NumEnt-1:0]             same_key;
  logic   [  KeyW-1:0]             b_key;
  logic   [NumEnt-1:0]             hit;
  logic                            hit_any;
  logic                            hit_own;
  logic                            hit_err;
  logic   [ SlotW-1:0]             hit_slot;
  logic   [EpochW-1:0]             hit_epoch;
  logic                            sub_push;  // a subordinate B enters the B queue
  logic                            bq_wr_ready;
  logic                            bq_push;
  b_rsp_t                          bq_data;
  // Answer register
  logic   [NumEnt-1:0]             ans_cand;
  logic   [NumEnt-1:0]             ans_onehot;
  logic   [  EntW-1:0]             ans_pick;
  logic                            ans_valid_q;
  logic   [  EntW-1:0]             ans_idx_q;
  logic                            ans_load;
  logic                            ans_push;
  logic   [NumEnt-1:0]             ans_mask;
  logic   [NumEnt-1:0]             freed;
  logic                            ord_valid;
  logic   [  EntW-1:0]             ord_idx;
  logic                            ord_wr_ready;
  logic   [NumEnt-1:0]             expired;
  logic   [NumEnt-1:0]             run;
  logic   [NumEnt-1:0]             clr;

  assign alloc_key    = {alloc_aw_i.src, alloc_aw_i.req.tag};
  assign alloc_is_own = alloc_own_i || fenced_i;
  assign b_key        = axi_rsp_i.b.id[KeyW-1:0];

  always_comb begin : oldest_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      oldest[e] = ((older_q[e] & valid_q) == '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reservation count: entries reserved at the pairing or allocated, not yet freed
  // ------------------------------------------------------------------------------------------
  assign avail_o = (cnt_q != MaxCnt);

  always_comb begin : cnt_next
    cnt_d = cnt_q;
    if (reserve_i && !(|freed)) cnt_d = cnt_q + 1'b1;
    if ((|freed) && !reserve_i) cnt_d = cnt_q - 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Allocation: lowest free entry (prefix chain over a parameter-sized vector)
  // ------------------------------------------------------------------------------------------
  always_comb begin : free_find
    logic below;
    below    = 1'b0;
    free_idx = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      free_onehot[e] = !valid_q[e] && !below;
      below          = below || !valid_q[e];
      if (free_onehot[e]) free_idx = free_idx | EntW'(e);
    end
  end

  always_comb begin : same_key_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      same_key[e] = valid_q[e] && (key_q[e] == alloc_key);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Subordinate B: the oldest valid entry of its key
  // ------------------------------------------------------------------------------------------
  always_comb begin : hit_find
    hit_slot  = '0;
    hit_epoch = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      hit[e] = valid_q[e] && oldest[e] && (key_q[e] == b_key);
      if (hit[e]) begin
        hit_slot  = hit_slot | slot_q[e];
        hit_epoch = hit_epoch | epoch_q[e];
      end
    end
  end

  assign hit_any   = |hit;
  assign hit_own   = |(hit & own_q);
  assign hit_err   = |(hit & err_q);
  assign sub_push  = axi_rsp_i.b_valid && !fenced_i && hit_any && !hit_own && bq_wr_ready;
  assign b_ready_o = fenced_i || !hit_any || (!hit_own && bq_wr_ready);

  // ------------------------------------------------------------------------------------------
  // SI answers: lowest valid, own, oldest entry that is not already in the answer register
  // ------------------------------------------------------------------------------------------
  assign ans_mask  = ans_valid_q ? (NumEnt'(1) << ans_idx_q) : '0;
  assign ans_cand  = valid_q & own_q & oldest & ~ans_mask;
  assign ans_push  = ans_valid_q && !sub_push && bq_wr_ready;
  assign ans_load  = (|ans_cand) && (!ans_valid_q || ans_push);

  always_comb begin : ans_find
    logic below;
    below    = 1'b0;
    ans_pick = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      ans_onehot[e] = ans_cand[e] && !below;
      below         = below || ans_cand[e];
      if (ans_onehot[e]) ans_pick = ans_pick | EntW'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ans_reg
    if (!rst_ni) begin
      ans_valid_q <= 1'b0;
      ans_idx_q   <= '0;
    end else begin
      if (ans_load) begin
        ans_valid_q <= 1'b1;
        ans_idx_q   <= ans_pick;
      end else if (ans_push) begin
        ans_valid_q <= 1'b0;
      end
    end
  end

  assign answer_o = ans_push;

  // ------------------------------------------------------------------------------------------
  // B queue input
  // ------------------------------------------------------------------------------------------
  assign bq_push  = sub_push || ans_push;

  always_comb begin : bq_build
    bq_data = '0;
    if (sub_push) begin
      bq_data.src   = b_key[KeyW-1:TagW];
      bq_data.tag   = b_key[TagW-1:0];
      bq_data.slot  = hit_slot;
      bq_data.epoch = hit_epoch;
      bq_data.resp  = hit_err ? ori_pkg::AxiRespSlverr : axi_rsp_i.b.resp;
      bq_data.user  = axi_rsp_i.b.user;
    end else begin
      bq_data.src   = key_q[ans_idx_q][KeyW-1:TagW];
      bq_data.tag   = key_q[ans_idx_q][TagW-1:0];
      bq_data.slot  = slot_q[ans_idx_q];
      bq_data.epoch = epoch_q[ans_idx_q];
      bq_data.resp  = ori_pkg::AxiRespSlverr;
      bq_data.user  = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table update. A freed entry's bit is cleared in every older mask when it is allocated
  // again, so a mask never names a later occupant.
  // ------------------------------------------------------------------------------------------
  assign freed = (sub_push ? hit : '0) | (ans_push ? (NumEnt'(1) << ans_idx_q) : '0);

  always_comb begin : table_next
    valid_d = valid_q & ~freed;
    own_d   = own_q | (fenced_i ? valid_q : '0);
    err_d   = err_q;
    older_d = older_q;
    if (w_last_i && ord_valid) err_d[ord_idx] = err_q[ord_idx] || w_err_i;
    if (alloc_i) begin
      for (int unsigned e = 0; e < NumEnt; e++) begin
        older_d[e] = older_q[e] & ~free_onehot;
      end
      older_d[free_idx] = same_key;
      valid_d           = valid_d | free_onehot;
      own_d[free_idx]   = alloc_is_own;
      err_d[free_idx]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : table_ctrl_reg
    if (!rst_ni) begin
      valid_q <= '0;
      own_q   <= '0;
      cnt_q   <= '0;
    end else begin
      valid_q <= valid_d;
      own_q   <= own_d;
      cnt_q   <= cnt_d;
    end
  end

  // err and older are read only for valid entries; both are written on allocation.
  always_ff @(posedge clk_i) begin : table_data_reg
    if (alloc_i || w_last_i) begin
      err_q   <= err_d;
      older_q <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin : entry_reg
    for (int unsigned e = 0; e < NumEnt; e++) begin
      if (alloc_i && free_onehot[e]) begin
        key_q[e]   <= alloc_key;
        slot_q[e]  <= alloc_aw_i.req.slot;
        epoch_q[e] <= alloc_aw_i.req.epoch;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Order of the W bursts that go to the subordinate: entry index per allocation, popped by
  // the last beat; flushed with the W queue while fenced.
  // ------------------------------------------------------------------------------------------
  logic [$clog2(NumEnt+1)-1:0] unused_order_level;

  ori_fifo #(
      .Depth (NumEnt),
      .data_t(logic [EntW-1:0])
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (fenced_i),
      .wr_valid_i(alloc_i && !alloc_is_own),
      .wr_ready_o(ord_wr_ready),
      .wr_data_i (free_idx),
      .rd_valid_o(ord_valid),
      .rd_ready_i(w_last_i),
      .rd_data_o (ord_idx),
      .level_o   (unused_order_level)
  );

  // ------------------------------------------------------------------------------------------
  // B queue
  // ------------------------------------------------------------------------------------------
  logic [$clog2(2+1)-1:0] b_queue_level;

  ori_fifo #(
      .Depth (2),
      .data_t(b_rsp_t)
  ) u_b_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(bq_push),
      .wr_ready_o(bq_wr_ready),
      .wr_data_i (bq_data),
      .rd_valid_o(b_valid_o),
      .rd_ready_i(b_ready_i),
      .rd_data_o (b_o),
      .level_o   (b_queue_level)
  );

  // ------------------------------------------------------------------------------------------
  // Timers
  // ------------------------------------------------------------------------------------------
  // A free entry's count is held at zero, so it starts from zero at its allocation; taken
  // from the valid register, so the allocation handshake is not on the counters' path.
  assign clr = ~valid_q;
  assign run = fenced_i ? '0 : (valid_q & ~own_q);

  ori_ni_si_timer #(
      .NumEnt(NumEnt)
  ) u_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .limit_i  (limit_i),
      .prog_i   (prog_i),
      .clr_i    (clr),
      .run_i    (run),
      .expired_o(expired)
  );

  assign expire_o = |(expired & valid_q & ~own_q);
  assign held_o   = |(valid_q & ~own_q);
  assign idle_o   = (cnt_q == '0) && (b_queue_level == '0) && !ans_valid_q;

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.ar_ready, axi_rsp_i.w_ready, axi_rsp_i.r,
                        axi_rsp_i.r_valid, alloc_aw_i.req,
                        alloc_aw_i.addrchk};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AllocHasFree, alloc_i |-> (|free_onehot), clk_i, rst_ni)
  `ORI_ASSERT(AllocWasReserved, alloc_i |-> (cnt_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(ReserveHasRoom, reserve_i |-> avail_o, clk_i, rst_ni)
  `ORI_ASSERT(OrderHasRoom, (alloc_i && !alloc_is_own) |-> ord_wr_ready, clk_i, rst_ni)
  `ORI_ASSERT(WLastHasEntry, (w_last_i && !fenced_i) |-> ord_valid, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(HitOneHot0, hit, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(AnswerPickOneHot0, ans_onehot, clk_i, rst_ni)
  `ORI_ASSERT(AnswerIsOwn, ans_valid_q |-> (valid_q[ans_idx_q] && own_q[ans_idx_q]), clk_i, rst_ni)
  `ORI_ASSERT(OneFreePerCycle, $onehot0(freed), clk_i, rst_ni)
  `ORI_ASSERT(CntInRange, cnt_q <= MaxCnt, clk_i, rst_ni)
  `ORI_ASSERT(BValidHeld, (b_valid_o && !b_ready_i) |=> b_valid_o, clk_i, rst_ni)
  // ID bits above {source, tag}, where the ID has any, are driven zero by the SI.
  if (KeyW < IdW) begin : g_id_upper_chk
    `ORI_ASSERT(BIdUpperZero, axi_rsp_i.b_valid |-> (axi_rsp_i.b.id[IdW-1:KeyW] == '0), clk_i,
                rst_ni)
  end

endmodule
