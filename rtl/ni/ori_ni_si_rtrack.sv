// ori_ni_si_rtrack: read entries and R path of the subordinate interface.
// Cfg.si_outstanding entries {valid, key = {source, tag}, slot, epoch, len, count, own, older},
// allocated (lowest free entry) when an AR is taken from VC2 (ar_valid_i / ar_ready_o): it
// waits for a free entry and, for a read that goes to the subordinate, for room in the AR
// queue (arq_*). own: answered by the SI (blocked_i at allocation, or the fence up). older and
// oldest as in the write tracker.
// Subordinate R beat: it belongs to the oldest valid entry of its key; offered to the R buffer
// with the entry's {slot, epoch} and beat index (its count) when that entry is not own, and
// counted; the beat with RLAST, or beat len + 1, frees the entry. It waits while the oldest
// entry of its key is own. Without an entry, or while fenced, it is taken and dropped.
// SI answers: an answer register takes the lowest valid, own, oldest entry and offers its
// remaining beats (len + 1 minus those received, each with its index) with RRESP SLVERR, zero
// data and RLAST on the last, one per cycle without a subordinate beat; answer_o pulses with
// the last one.
// beat_same_o: beat_o has the key of the R buffer's open run (run_i, registers), from a compare
// per entry register selected by the hit or answer index (no compare on the R handshake path).
// Timers: one per entry, running while valid and not own, paused in tick periods with progress
// in this direction (prog_i); expire_o raises the fence.
// Latency: combinational from the R channel to the R buffer input; AR to the AR queue in the
// cycle it is taken.
`include "ori_assert.svh"

module ori_ni_si_rtrack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           axi_rsp_t = logic,
    parameter  type           src_req_t = logic,
    parameter  type           r_beat_t  = logic,
    parameter  bit            Axi5      = 1'b0,                  // AXI5 RPOISON, RDATACHK
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // AR from the request unpacker
    input  logic                    ar_valid_i,
    output logic                    ar_ready_o,
    input  src_req_t                ar_i,
    // Fence and quiesce: blocked_i = answered by the SI
    input  logic                    blocked_i,
    input  logic                    fenced_i,
    // AR queue toward the subordinate
    output logic                    arq_valid_o,
    input  logic                    arq_ready_i,
    output src_req_t                arq_o,
    // AXI R channel
    input  axi_rsp_t                axi_rsp_i,
    output logic                    r_ready_o,
    // R beats to the R buffer
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output r_beat_t                 beat_o,
    output logic                    data_chk_o,    // AXI5: a beat taken failed its RDATACHK
    // Open run of the R buffer, and whether beat_o belongs to it
    input  r_beat_t                 run_i,
    output logic                    beat_same_o,
    // Timebase and SI limit
    input  logic                    tick_i,
    input  logic     [TimeoutW-1:0] limit_i,
    // A handshake of the subordinate in this direction (pauses the timers)
    input  logic                    prog_i,
    // Status: a timer expired; an entry is held for the subordinate; an SI answer ended;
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
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned KeyW = NodeW + TagW;
  localparam int unsigned NumEnt = Cfg.si_outstanding;
  localparam int unsigned EntW = ori_pkg::clog2_min1(NumEnt);

  `ORI_ASSERT_INIT(IdFitsSourceTag, KeyW <= IdW)

  logic    [NumEnt-1:0]             valid_d;
  logic    [NumEnt-1:0]             valid_q;
  logic    [NumEnt-1:0]             own_d;
  logic    [NumEnt-1:0]             own_q;
  logic    [NumEnt-1:0][BeatsW-1:0] cnt_d;
  logic    [NumEnt-1:0][BeatsW-1:0] cnt_q;
  logic    [NumEnt-1:0][  KeyW-1:0] key_q;
  logic    [NumEnt-1:0][ SlotW-1:0] slot_q;
  logic    [NumEnt-1:0][EpochW-1:0] epoch_q;
  logic    [NumEnt-1:0][BeatsW-1:0] len_q;
  logic    [NumEnt-1:0][NumEnt-1:0] older_d;
  logic    [NumEnt-1:0][NumEnt-1:0] older_q;
  logic    [NumEnt-1:0]             oldest;
  logic    [  KeyW-1:0]             alloc_key;
  logic                             alloc;
  logic    [NumEnt-1:0]             free_onehot;
  logic    [  EntW-1:0]             free_idx;
  logic                             free_any;
  logic    [NumEnt-1:0]             same_key;
  logic    [  KeyW-1:0]             r_key;
  logic    [NumEnt-1:0]             hit;
  logic                             hit_any;
  logic                             hit_own;
  logic    [ SlotW-1:0]             hit_slot;
  logic    [EpochW-1:0]             hit_epoch;
  logic    [BeatsW-1:0]             hit_cnt;
  logic    [BeatsW-1:0]             hit_len;
  logic                             sub_offer;
  logic                             sub_last;
  logic                             sub_push;
  r_beat_t                          sub_beat;
  r_beat_t                          ans_beat;
  // Answer register
  logic    [NumEnt-1:0]             ans_cand;
  logic    [NumEnt-1:0]             ans_onehot;
  logic    [  EntW-1:0]             ans_pick;
  logic    [BeatsW-1:0]             ans_pick_cnt;
  logic                             ans_valid_q;
  logic    [  EntW-1:0]             ans_idx_q;
  logic    [BeatsW-1:0]             ans_cnt_q;
  logic                             ans_load;
  logic                             ans_go;
  logic                             ans_last;
  logic    [NumEnt-1:0]             ent_in_run;
  logic                             sub_same;
  logic                             ans_same;
  logic    [NumEnt-1:0]             freed;
  logic    [NumEnt-1:0]             expired;
  logic    [NumEnt-1:0]             run;
  logic    [NumEnt-1:0]             clr;

  always_comb begin : oldest_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      oldest[e] = ((older_q[e] & valid_q) == '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Allocation: lowest free entry; a read for the subordinate also needs AR queue room.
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
    free_any = below;
  end

  assign alloc_key   = {ar_i.src, ar_i.req.tag};
  assign ar_ready_o  = free_any && (blocked_i || arq_ready_i);
  assign alloc       = ar_valid_i && ar_ready_o;
  assign arq_valid_o = ar_valid_i && free_any && !blocked_i;
  assign arq_o       = ar_i;

  always_comb begin : same_key_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      same_key[e] = valid_q[e] && (key_q[e] == alloc_key);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Subordinate R beat: the oldest valid entry of its key
  // ------------------------------------------------------------------------------------------
  assign r_key = axi_rsp_i.r.id[KeyW-1:0];

  always_comb begin : hit_find
    hit_slot  = '0;
    hit_epoch = '0;
    hit_cnt   = '0;
    hit_len   = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      hit[e] = valid_q[e] && oldest[e] && (key_q[e] == r_key);
      if (hit[e]) begin
        hit_slot  = hit_slot | slot_q[e];
        hit_epoch = hit_epoch | epoch_q[e];
        hit_cnt   = hit_cnt | cnt_q[e];
        hit_len   = hit_len | len_q[e];
      end
    end
  end

  assign hit_any   = |hit;
  assign hit_own   = |(hit & own_q);
  assign sub_offer = axi_rsp_i.r_valid && !fenced_i && hit_any && !hit_own;
  // The burst ends with RLAST or at beat len + 1, whichever comes first.
  assign sub_last  = axi_rsp_i.r.last || (hit_cnt == hit_len);
  assign sub_push  = sub_offer && beat_ready_i;
  assign r_ready_o = fenced_i || !hit_any || (!hit_own && beat_ready_i);

  logic r_chk_fail;

  always_comb begin : sub_beat_build
    sub_beat        = '0;
    sub_beat.src    = r_key[KeyW-1:TagW];
    sub_beat.tag    = r_key[TagW-1:0];
    sub_beat.slot   = hit_slot;
    sub_beat.epoch  = hit_epoch;
    sub_beat.resp   = axi_rsp_i.r.resp;
    sub_beat.last   = sub_last;
    sub_beat.idx    = hit_cnt;
    sub_beat.user   = axi_rsp_i.r.user;
    sub_beat.data   = axi_rsp_i.r.data;
    sub_beat.poison = Axi5 && ((|axi_rsp_i.r.poison) || r_chk_fail);
  end

  // AXI5: the subordinate's beat is checked as it is taken; a failed lane poisons it and is
  // an event. The SI's own beats and dropped beats are not checked.
  if (Axi5) begin : g_r_chk
    logic [$bits(axi_rsp_i.r.datachk)-1:0] lane_fail;

    ori_byte_parity_chk #(
        .Width(Cfg.axi_data_w)
    ) u_r_chk (
        .data_i(axi_rsp_i.r.data),
        .chk_i (axi_rsp_i.r.datachk),
        .fail_o(lane_fail),
        .any_o (r_chk_fail)
    );

    logic unused_lane_fail;
    assign unused_lane_fail = ^lane_fail;
  end else begin : g_no_r_chk
    assign r_chk_fail = 1'b0;
  end

  assign data_chk_o = sub_push && r_chk_fail;

  // ------------------------------------------------------------------------------------------
  // SI answers: one read at a time, its remaining beats
  // ------------------------------------------------------------------------------------------
  assign ans_cand   = valid_q & own_q & oldest;
  assign ans_load   = !ans_valid_q && (|ans_cand);

  always_comb begin : ans_find
    logic below;
    below        = 1'b0;
    ans_pick     = '0;
    ans_pick_cnt = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      ans_onehot[e] = ans_cand[e] && !below;
      below         = below || ans_cand[e];
      if (ans_onehot[e]) begin
        ans_pick     = ans_pick | EntW'(e);
        ans_pick_cnt = ans_pick_cnt | cnt_q[e];
      end
    end
  end

  assign ans_last = (ans_cnt_q == len_q[ans_idx_q]);
  assign ans_go   = ans_valid_q && !sub_offer && beat_ready_i;
  assign answer_o = ans_go && ans_last;

  always_comb begin : ans_beat_build
    ans_beat       = '0;
    ans_beat.src   = key_q[ans_idx_q][KeyW-1:TagW];
    ans_beat.tag   = key_q[ans_idx_q][TagW-1:0];
    ans_beat.slot  = slot_q[ans_idx_q];
    ans_beat.epoch = epoch_q[ans_idx_q];
    ans_beat.resp  = ori_pkg::AxiRespSlverr;
    ans_beat.last  = ans_last;
    ans_beat.idx   = ans_cnt_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ans_reg
    if (!rst_ni) begin
      ans_valid_q <= 1'b0;
      ans_idx_q   <= '0;
      ans_cnt_q   <= '0;
    end else begin
      if (ans_load) begin
        ans_valid_q <= 1'b1;
        ans_idx_q   <= ans_pick;
        ans_cnt_q   <= ans_pick_cnt;
      end else if (ans_go) begin
        ans_valid_q <= !ans_last;
        ans_cnt_q   <= ans_cnt_q + 1'b1;
      end
    end
  end

  assign beat_valid_o = sub_offer || ans_valid_q;
  assign beat_o       = sub_offer ? sub_beat : ans_beat;

  // ------------------------------------------------------------------------------------------
  // Open run of the R buffer: entry registers against its registered key, ahead of the hit
  // ------------------------------------------------------------------------------------------
  always_comb begin : run_match
    for (int unsigned e = 0; e < NumEnt; e++) begin
      ent_in_run[e] = (key_q[e] == {run_i.src, run_i.tag}) && (slot_q[e] == run_i.slot) &&
          (epoch_q[e] == run_i.epoch);
    end
  end

  // A subordinate beat has the key of its hit entry and its RRESP; an answer beat the key of
  // the answered entry and SLVERR.
  assign sub_same = (|(hit & ent_in_run)) && (axi_rsp_i.r.resp == run_i.resp);
  assign ans_same = ent_in_run[ans_idx_q] && (run_i.resp == ori_pkg::AxiRespSlverr);
  assign beat_same_o = sub_offer ? sub_same : ans_same;

  // ------------------------------------------------------------------------------------------
  // Table update
  // ------------------------------------------------------------------------------------------
  assign freed = ((sub_push && sub_last) ? hit : '0) |
      ((ans_go && ans_last) ? (NumEnt'(1) << ans_idx_q) : '0);

  always_comb begin : table_next
    valid_d = valid_q & ~freed;
    own_d   = own_q | (fenced_i ? valid_q : '0);
    cnt_d   = cnt_q;
    older_d = older_q;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      if (sub_push && hit[e]) cnt_d[e] = cnt_q[e] + 1'b1;
    end
    if (alloc) begin
      for (int unsigned e = 0; e < NumEnt; e++) begin
        older_d[e] = older_q[e] & ~free_onehot;
      end
      older_d[free_idx] = same_key;
      valid_d           = valid_d | free_onehot;
      own_d[free_idx]   = blocked_i || fenced_i;
      cnt_d[free_idx]   = '0;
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

  // older is read only for valid entries and written on allocation.
  always_ff @(posedge clk_i) begin : older_reg
    if (alloc) begin
      older_q <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin : entry_reg
    for (int unsigned e = 0; e < NumEnt; e++) begin
      if (alloc && free_onehot[e]) begin
        key_q[e]   <= alloc_key;
        slot_q[e]  <= ar_i.req.slot;
        epoch_q[e] <= ar_i.req.epoch;
        len_q[e]   <= ar_i.req.len[BeatsW-1:0];
      end
    end
  end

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
  assign idle_o   = (valid_q == '0) && !ans_valid_q;

  logic unused_run;
  assign unused_run = ^{run_i.last, run_i.idx, run_i.user, run_i.data, run_i.poison};

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.ar_ready, axi_rsp_i.w_ready, axi_rsp_i.b,
                        axi_rsp_i.b_valid, ar_i.req};
  // Without Axi5 the subordinate's AXI5 fields are ignored.
  logic unused_r_axi5;
  assign unused_r_axi5 = Axi5 ? 1'b0 : ^{axi_rsp_i.r.poison, axi_rsp_i.r.datachk};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(LenInRange, alloc |-> (ar_i.req.len[ori_pkg::AxiLenW-1:BeatsW] == '0), clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(HitOneHot0, hit, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(AnswerPickOneHot0, ans_onehot, clk_i, rst_ni)
  `ORI_ASSERT(AnswerIsOwn, ans_valid_q |-> (valid_q[ans_idx_q] && own_q[ans_idx_q]), clk_i, rst_ni)
  `ORI_ASSERT(OneFreePerCycle, $onehot0(freed), clk_i, rst_ni)
  `ORI_ASSERT(ArHeldStable, (ar_valid_i && !ar_ready_o) |=> ar_valid_i, clk_i, rst_ni)
  if (KeyW < IdW) begin : g_id_upper_chk
    `ORI_ASSERT(RIdUpperZero, axi_rsp_i.r_valid |-> (axi_rsp_i.r.id[IdW-1:KeyW] == '0), clk_i,
                rst_ni)
  end

endmodule
