// ori_ni_mi_timeout: timeout and loss answers of the manager interface (AXI network interface
// specification, "Timeout", "Response identification"). Per slot: a saturating tick counter
// (cleared at allocation and, for a write, at its W done), armed and answered flags, the epoch
// and the count of network R beats delivered. A network slot is answered SLVERR when it is the
// oldest of its tag and either its count has reached timeout_limit_i (0: off; a read armed at
// issue, a write at W done) with no response of its tag at the unpacker, or the unpacker
// reports a live response of a younger slot of its tag (lost_req_i: the slot's response was
// lost). One slot per cycle (lowest index, 16 parallel conditions, prefix-OR select) goes into
// a one-entry answer register toward the local responder {read, slot, tag, remaining beats};
// timeout_o or lost_o pulses; the tag is held (hold_o) until its answer completes, so the
// answer keeps the tag's response order. An answered slot stays answered until reallocated,
// and its next allocation advances its epoch (alloc_epoch_o).
// Handshakes: to_valid_o/to_ready_i (the register holds until taken). Latency: an expiry at a
// tick edge is registered, taken one cycle later; the answer is offered the cycle after that.
`include "ori_assert.svh"

module ori_ni_mi_timeout #(
    parameter  ori_pkg::cfg_t Cfg      = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumTags  = ori_pkg::NumTags,
    localparam int unsigned   TagW     = ori_pkg::TagW,
    localparam int unsigned   LenW     = ori_pkg::AxiLenW,
    localparam int unsigned   BeatsW   = ori_pkg::BeatsW,
    localparam int unsigned   EpochW   = ori_pkg::EpochW,
    localparam int unsigned   TimeoutW = ori_pkg::TimeoutW,
    localparam int unsigned   NumSlots = Cfg.mi_outstanding,
    localparam int unsigned   SlotW    = ori_pkg::clog2_min1(NumSlots)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Timebase: one-cycle tick and the limit in ticks (0: off)
    input  logic                            tick_i,
    input  logic [TimeoutW-1:0]             limit_i,
    // Allocation of a slot at issue
    input  logic                            alloc_i,
    input  logic [   SlotW-1:0]             alloc_slot_i,
    input  logic                            alloc_net_i,      // enters the network
    input  logic                            alloc_write_i,
    output logic [  EpochW-1:0]             alloc_epoch_o,    // epoch of the allocated slot
    // W data of a network write all taken (W done)
    input  logic                            wdone_i,
    input  logic [   SlotW-1:0]             wdone_slot_i,
    // Outstanding table, by slot
    input  logic [NumSlots-1:0]             slot_valid_i,
    input  logic [NumSlots-1:0]             slot_head_i,      // oldest of its tag
    input  logic [NumSlots-1:0]             slot_net_i,       // toward the network
    input  logic [NumSlots-1:0][  TagW-1:0] slot_tag_i,
    input  logic [NumSlots-1:0]             slot_dir_i,       // 0 write, 1 read
    input  logic [NumSlots-1:0][  LenW-1:0] slot_len_i,
    output logic [NumSlots-1:0]             slot_answered_o,
    output logic [NumSlots-1:0][EpochW-1:0] slot_epoch_o,
    output logic [NumSlots-1:0][  BeatsW:0] slot_pos_o,       // network R beats delivered
    // Unpacker: busy tags, loss requests, network R beats entering the R buffer
    input  logic [ NumTags-1:0]             tag_busy_i,
    input  logic [ NumTags-1:0]             lost_req_i,
    input  logic                            r_beat_i,
    input  logic [   SlotW-1:0]             r_beat_slot_i,
    // Local answer toward the local responder
    output logic                            to_valid_o,
    input  logic                            to_ready_i,
    output logic                            to_read_o,
    output logic [   SlotW-1:0]             to_slot_o,
    output logic [    TagW-1:0]             to_tag_o,
    output logic [    LenW-1:0]             to_len_o,         // R beats minus one
    output logic [ NumTags-1:0]             hold_o,
    // Completions, with the tag of the completing slot
    input  logic                            cpl_b_i,
    input  logic [    TagW-1:0]             cpl_b_tag_i,
    input  logic                            cpl_r_i,
    input  logic [    TagW-1:0]             cpl_r_tag_i,
    // Events and status
    output logic                            timeout_o,
    output logic                            lost_o,
    output logic                            idle_o            // no answer pending
);

  localparam int unsigned PosW = BeatsW + 1;
  localparam logic [TimeoutW-1:0] TickMax = '1;
  localparam logic [PosW-1:0] PosMax = PosW'(ori_pkg::MaxBurstBeats);

  `ORI_ASSERT_INIT(SlotsInRange, (NumSlots >= 1) && (NumSlots <= ori_pkg::OnehotFnW))

  // ------------------------------------------------------------------------------------------
  // Per slot: tick count, registered expiry, armed and answered flags, epoch, delivered beats
  // ------------------------------------------------------------------------------------------
  logic [NumSlots-1:0][TimeoutW-1:0] cnt_q;
  logic [NumSlots-1:0][TimeoutW-1:0] cnt_d;
  logic [NumSlots-1:0]               expired_q;
  logic [NumSlots-1:0]               expired_d;
  logic [NumSlots-1:0]               armed_q;
  logic [NumSlots-1:0]               armed_d;
  logic [NumSlots-1:0]               answered_q;
  logic [NumSlots-1:0]               answered_d;
  logic [NumSlots-1:0][  EpochW-1:0] epoch_q;
  logic [NumSlots-1:0][  EpochW-1:0] epoch_d;
  logic [NumSlots-1:0][    PosW-1:0] pos_q;
  logic [NumSlots-1:0][    PosW-1:0] pos_d;
  logic [NumSlots-1:0]               alloc_hit;
  logic [NumSlots-1:0]               wdone_hit;
  logic [NumSlots-1:0]               eligible;
  logic [NumSlots-1:0]               fire_onehot;
  logic                              fire;
  logic                              fire_lost;
  logic [   SlotW-1:0]               fire_slot;
  logic [    TagW-1:0]               fire_tag;
  logic                              fire_read;
  logic [    LenW-1:0]               fire_len;
  logic [    PosW-1:0]               fire_pos;
  logic                              limit_on;
  logic                              to_valid_q;

  assign limit_on = (limit_i != '0);

  always_comb begin : slot_decode
    for (int unsigned s = 0; s < NumSlots; s++) begin
      alloc_hit[s] = alloc_i && (alloc_slot_i == SlotW'(s));
      wdone_hit[s] = wdone_i && (wdone_slot_i == SlotW'(s));
    end
  end

  // A write's count restarts at its W done, so that its timer runs from the last W flit.
  always_comb begin : slot_count_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      cnt_d[s]     = cnt_q[s];
      expired_d[s] = limit_on && (cnt_q[s] >= limit_i);
      if (tick_i && (cnt_q[s] != TickMax)) cnt_d[s] = cnt_q[s] + TimeoutW'(1);
      if (alloc_hit[s] || wdone_hit[s]) begin
        cnt_d[s]     = '0;
        expired_d[s] = 1'b0;
      end
    end
  end

  always_comb begin : slot_flags_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      armed_d[s]    = armed_q[s] || wdone_hit[s];
      answered_d[s] = answered_q[s] || fire_onehot[s];
      epoch_d[s]    = epoch_q[s];
      if (alloc_hit[s]) begin
        armed_d[s]    = alloc_net_i && !alloc_write_i;
        answered_d[s] = 1'b0;
        epoch_d[s]    = alloc_epoch_o;
      end
    end
  end

  always_comb begin : slot_pos_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      pos_d[s] = pos_q[s];
      if (r_beat_i && (r_beat_slot_i == SlotW'(s)) && (pos_q[s] != PosMax)) begin
        pos_d[s] = pos_q[s] + PosW'(1);
      end
      if (alloc_hit[s]) pos_d[s] = '0;
    end
  end

  // The epoch advances when a slot whose transaction was answered here is reused.
  assign alloc_epoch_o = epoch_q[alloc_slot_i] + EpochW'(answered_q[alloc_slot_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
    if (!rst_ni) begin
      cnt_q      <= '0;
      expired_q  <= '0;
      armed_q    <= '0;
      answered_q <= '0;
      epoch_q    <= '0;
      pos_q      <= '0;
    end else begin
      cnt_q      <= cnt_d;
      expired_q  <= expired_d;
      armed_q    <= armed_d;
      answered_q <= answered_d;
      epoch_q    <= epoch_d;
      pos_q      <= pos_d;
    end
  end

  assign slot_answered_o = answered_q;
  assign slot_epoch_o    = epoch_q;
  assign slot_pos_o      = pos_q;

  // ------------------------------------------------------------------------------------------
  // Answer select: the oldest network slot of its tag, not answered, the answer register free,
  // and either expired (no response of the tag at the unpacker) or proved lost.
  // ------------------------------------------------------------------------------------------
  logic [NumTags-1:0] hold_q;
  logic [NumTags-1:0] hold_d;

  always_comb begin : answer_eligible
    for (int unsigned s = 0; s < NumSlots; s++) begin
      eligible[s] = slot_valid_i[s] && slot_net_i[s] && slot_head_i[s] && !answered_q[s] &&
          !to_valid_q && !hold_q[slot_tag_i[s]] &&
          ((armed_q[s] && expired_q[s] && !tag_busy_i[slot_tag_i[s]]) ||
           lost_req_i[slot_tag_i[s]]);
    end
  end

  assign fire_onehot = NumSlots'(ori_pkg::lowest_onehot(ori_pkg::OnehotFnW'(eligible)));
  assign fire        = |eligible;

  always_comb begin : answer_fields
    fire_slot = '0;
    fire_tag  = '0;
    fire_read = 1'b0;
    fire_len  = '0;
    fire_pos  = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (fire_onehot[s]) begin
        fire_slot = fire_slot | SlotW'(s);
        fire_tag  = fire_tag | slot_tag_i[s];
        fire_read = fire_read | slot_dir_i[s];
        fire_len  = fire_len | slot_len_i[s];
        fire_pos  = fire_pos | pos_q[s];
      end
    end
    fire_lost = fire && lost_req_i[fire_tag];
  end

  assign timeout_o = fire && !fire_lost;
  assign lost_o    = fire_lost;

  // ------------------------------------------------------------------------------------------
  // Answer register: a read gets the beats the network has not delivered.
  // ------------------------------------------------------------------------------------------
  logic             to_read_q;
  logic [SlotW-1:0] to_slot_q;
  logic [ TagW-1:0] to_tag_q;
  logic [ LenW-1:0] to_len_q;
  logic [ LenW-1:0] rest_len;

  assign rest_len = (LenW'(fire_pos) >= fire_len) ? '0 : fire_len - LenW'(fire_pos);

  always_ff @(posedge clk_i or negedge rst_ni) begin : answer_valid_reg
    if (!rst_ni) begin
      to_valid_q <= 1'b0;
    end else if (fire) begin
      to_valid_q <= 1'b1;
    end else if (to_ready_i) begin
      to_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : answer_data_reg
    if (fire) begin
      to_read_q <= fire_read;
      to_slot_q <= fire_slot;
      to_tag_q  <= fire_tag;
      to_len_q  <= fire_read ? rest_len : '0;
    end
  end

  assign to_valid_o = to_valid_q;
  assign to_read_o  = to_read_q;
  assign to_slot_o  = to_slot_q;
  assign to_tag_o   = to_tag_q;
  assign to_len_o   = to_len_q;

  // ------------------------------------------------------------------------------------------
  // Hold of a tag whose answer is pending: its first completion is that answer.
  // ------------------------------------------------------------------------------------------
  always_comb begin : hold_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      hold_d[t] = hold_q[t];
      if ((cpl_b_i && (cpl_b_tag_i == TagW'(t))) || (cpl_r_i && (cpl_r_tag_i == TagW'(t)))) begin
        hold_d[t] = 1'b0;
      end
      if (fire && (fire_tag == TagW'(t))) hold_d[t] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : hold_reg
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;
  assign idle_o = !to_valid_q && !(|hold_q);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(FireOneHot, fire_onehot, clk_i, rst_ni)
  `ORI_ASSERT(AnswerHeld, (to_valid_o && !to_ready_i) |=> (to_valid_o && $stable(to_slot_o)),
              clk_i, rst_ni)
  // A tag has at most one answer pending, and no response of it completes in its fire cycle.
  `ORI_ASSERT(FireOnUnheldTag, fire |-> !hold_q[fire_tag], clk_i, rst_ni)
  `ORI_ASSERT(NoCplOnFireB, (fire && cpl_b_i) |-> (cpl_b_tag_i != fire_tag), clk_i, rst_ni)
  `ORI_ASSERT(NoCplOnFireR, (fire && cpl_r_i) |-> (cpl_r_tag_i != fire_tag), clk_i, rst_ni)
  `ORI_ASSERT(WdoneOnValidSlot, wdone_i |-> slot_valid_i[wdone_slot_i], clk_i, rst_ni)
  `ORI_ASSERT(AllocOnFreeSlot, alloc_i |-> !slot_valid_i[alloc_slot_i], clk_i, rst_ni)
  `ORI_ASSERT(BeatOnLiveSlot,
              r_beat_i |-> (slot_valid_i[r_beat_slot_i] && !answered_q[r_beat_slot_i]), clk_i,
              rst_ni)

endmodule
