// ori_ni_mi_timeout: transaction timeout of the manager interface (AXI network interface
// specification, "Timeout"). Per outstanding slot a saturating tick counter, cleared at
// allocation; a network read may time out from its issue, a network write once its W packet
// has left (its tail flit), so its B does not precede its W data. A slot expires when its count
// reaches timeout_limit_i (0: off). Only the oldest transaction of a tag may time out, and not
// while a response of that tag is at or inside the unpacker, so the local answer keeps the
// tag's response order. Expiry of one slot per cycle (lowest index, 16 parallel compares):
// the slot and its tag are recorded in a one-entry register toward the local responder
// (SLVERR; a read gets the beats the network has not delivered yet, RLAST on the last), the
// tag gets a drop mark, timeout_o pulses, and hold_o keeps the network responses of that tag
// waiting until the local answer completes. Drop marks are counted per tag; the unpacker uses
// one per dropped late response. A tag's marks are retired when no new mark came for
// timeout_limit_i ticks (each mark is then at least that old).
// Handshakes: to_valid_o/to_ready_i (the register holds until taken). Latency: a slot that
// expires at a tick edge (counter register) is seen one cycle later (expiry register), the
// local answer is offered the cycle after the expiry is taken.
`include "ori_assert.svh"

module ori_ni_mi_timeout #(
    parameter  ori_pkg::cfg_t Cfg      = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumTags  = ori_pkg::NumTags,
    localparam int unsigned   TagW     = ori_pkg::TagW,
    localparam int unsigned   LenW     = ori_pkg::AxiLenW,
    localparam int unsigned   TimeoutW = ori_pkg::TimeoutW,
    localparam int unsigned   NumSlots = Cfg.mi_outstanding,
    localparam int unsigned   SlotW    = ori_pkg::clog2_min1(NumSlots)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Timebase: one-cycle tick and the limit in ticks (0: off)
    input  logic                          tick_i,
    input  logic [TimeoutW-1:0]           limit_i,
    // Allocation of a slot at issue
    input  logic                          alloc_i,
    input  logic [   SlotW-1:0]           alloc_slot_i,
    input  logic                          alloc_net_i,     // enters the network
    input  logic                          alloc_write_i,
    // W packet of a network write sent (its tail flit)
    input  logic                          wdone_i,
    input  logic [   SlotW-1:0]           wdone_slot_i,
    // Outstanding table, by slot
    input  logic [NumSlots-1:0]           slot_valid_i,
    input  logic [NumSlots-1:0]           slot_head_i,     // oldest of its tag
    input  logic [NumSlots-1:0][TagW-1:0] slot_tag_i,
    input  logic [NumSlots-1:0]           slot_dir_i,      // 0 write, 1 read
    input  logic [NumSlots-1:0][LenW-1:0] slot_len_i,
    // Unpacker: a response of the tag is presented or in progress
    input  logic [ NumTags-1:0]           tag_busy_i,
    // Network R beat entering the AXI R queue
    input  logic                          r_beat_i,
    input  logic [    TagW-1:0]           r_beat_tag_i,
    input  logic                          r_beat_last_i,   // RLAST
    // Local answer toward the local responder
    output logic                          to_valid_o,
    input  logic                          to_ready_i,
    output logic                          to_read_o,
    output logic [    TagW-1:0]           to_tag_o,
    output logic [    LenW-1:0]           to_len_o,        // R beats minus one
    // Drop marks and response hold, by tag
    output logic [ NumTags-1:0]           drop_mark_o,
    input  logic                          drop_use_i,
    input  logic [    TagW-1:0]           drop_use_tag_i,
    output logic [ NumTags-1:0]           hold_o,
    // Completions (the first completion of a held tag is its local answer)
    input  logic                          cpl_b_i,
    input  logic [    TagW-1:0]           cpl_b_tag_i,
    input  logic                          cpl_r_i,
    input  logic [    TagW-1:0]           cpl_r_tag_i,
    // Event
    output logic                          timeout_o
);

  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  // Drop marks per tag, saturating: at most one per timeout of the tag that has not been
  // answered by a late response or retired; a tag that keeps timing out against a
  // destination that never answers saturates the count, which only delays the retirement.
  localparam int unsigned DropW = 5;
  localparam logic [TimeoutW-1:0] TickMax = '1;
  localparam logic [DropW-1:0] DropMax = '1;
  localparam logic [BeatsW-1:0] BeatsMax = '1;

  `ORI_ASSERT_INIT(SlotsInRange, (NumSlots >= 1) && (NumSlots <= ori_pkg::OnehotFnW))

  // ------------------------------------------------------------------------------------------
  // Per slot: tick count, registered expiry, armed (may time out) and answered flags
  // ------------------------------------------------------------------------------------------
  logic [NumSlots-1:0][TimeoutW-1:0] cnt_q;
  logic [NumSlots-1:0][TimeoutW-1:0] cnt_d;
  logic [NumSlots-1:0]               expired_q;
  logic [NumSlots-1:0]               expired_d;
  logic [NumSlots-1:0]               armed_q;
  logic [NumSlots-1:0]               armed_d;
  logic [NumSlots-1:0]               answered_q;
  logic [NumSlots-1:0]               answered_d;
  logic [NumSlots-1:0]               eligible;
  logic [NumSlots-1:0]               fire_onehot;
  logic                              fire;
  logic [    TagW-1:0]               fire_tag;
  logic                              fire_read;
  logic [    LenW-1:0]               fire_len;
  logic                              limit_on;

  assign limit_on = (limit_i != '0);

  always_comb begin : slot_count_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      cnt_d[s]     = cnt_q[s];
      expired_d[s] = limit_on && (cnt_q[s] >= limit_i);
      if (tick_i && (cnt_q[s] != TickMax)) cnt_d[s] = cnt_q[s] + TimeoutW'(1);
      if (alloc_i && (alloc_slot_i == SlotW'(s))) begin
        cnt_d[s]     = '0;
        expired_d[s] = 1'b0;
      end
    end
  end

  always_comb begin : slot_flags_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      armed_d[s]    = armed_q[s];
      answered_d[s] = answered_q[s] || fire_onehot[s];
      if (wdone_i && (wdone_slot_i == SlotW'(s))) armed_d[s] = 1'b1;
      if (alloc_i && (alloc_slot_i == SlotW'(s))) begin
        armed_d[s]    = alloc_net_i && !alloc_write_i;
        answered_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
    if (!rst_ni) begin
      cnt_q      <= '0;
      expired_q  <= '0;
      armed_q    <= '0;
      answered_q <= '0;
    end else begin
      cnt_q      <= cnt_d;
      expired_q  <= expired_d;
      armed_q    <= armed_d;
      answered_q <= answered_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Expiry select: the oldest transaction of its tag, no response of the tag at the unpacker,
  // the local answer register free. Lowest eligible slot wins.
  // ------------------------------------------------------------------------------------------
  logic to_valid_q;

  always_comb begin : expiry_eligible
    for (int unsigned s = 0; s < NumSlots; s++) begin
      eligible[s] = slot_valid_i[s] && slot_head_i[s] && armed_q[s] && !answered_q[s] &&
          expired_q[s] && !tag_busy_i[slot_tag_i[s]] && !to_valid_q;
    end
  end

  assign fire_onehot = NumSlots'(ori_pkg::lowest_onehot(ori_pkg::OnehotFnW'(eligible)));
  assign fire        = |eligible;

  always_comb begin : expiry_fields
    fire_tag  = '0;
    fire_read = 1'b0;
    fire_len  = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (fire_onehot[s]) begin
        fire_tag  = fire_tag | slot_tag_i[s];
        fire_read = fire_read | slot_dir_i[s];
        fire_len  = fire_len | slot_len_i[s];
      end
    end
  end

  assign timeout_o = fire;

  // ------------------------------------------------------------------------------------------
  // R beats already delivered for the oldest read of each tag: a timed-out read gets the rest
  // ------------------------------------------------------------------------------------------
  logic [NumTags-1:0][BeatsW-1:0] dlv_q;
  logic [NumTags-1:0][BeatsW-1:0] dlv_d;
  logic [   LenW-1:0]             fire_dlv;
  logic [   LenW-1:0]             rest_len;

  always_comb begin : delivered_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      dlv_d[t] = dlv_q[t];
      if (r_beat_i && (r_beat_tag_i == TagW'(t))) begin
        dlv_d[t] = r_beat_last_i ? '0 : ((dlv_q[t] == BeatsMax) ? BeatsMax : dlv_q[t] + 1'b1);
      end
      if (fire && (fire_tag == TagW'(t))) dlv_d[t] = '0;
    end
  end

  assign fire_dlv = LenW'(dlv_q[fire_tag]);
  assign rest_len = (fire_dlv >= fire_len) ? '0 : fire_len - fire_dlv;

  // ------------------------------------------------------------------------------------------
  // Local answer register
  // ------------------------------------------------------------------------------------------
  logic            to_read_q;
  logic [TagW-1:0] to_tag_q;
  logic [LenW-1:0] to_len_q;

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
      to_tag_q  <= fire_tag;
      to_len_q  <= fire_read ? rest_len : '0;
    end
  end

  assign to_valid_o = to_valid_q;
  assign to_read_o  = to_read_q;
  assign to_tag_o   = to_tag_q;
  assign to_len_o   = to_len_q;

  // ------------------------------------------------------------------------------------------
  // Drop marks, their retirement, and the hold of a tag whose local answer is pending
  // ------------------------------------------------------------------------------------------
  logic [NumTags-1:0][   DropW-1:0] drop_q;
  logic [NumTags-1:0][   DropW-1:0] drop_d;
  logic [NumTags-1:0][TimeoutW-1:0] age_q;
  logic [NumTags-1:0][TimeoutW-1:0] age_d;
  logic [NumTags-1:0]               retire_q;
  logic [NumTags-1:0]               retire_d;
  logic [NumTags-1:0]               hold_q;
  logic [NumTags-1:0]               hold_d;
  logic [NumTags-1:0]               mark_new;

  always_comb begin : drop_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      mark_new[t] = fire && (fire_tag == TagW'(t));
      drop_d[t]   = drop_q[t];
      if (mark_new[t]) begin
        drop_d[t] = (drop_q[t] == DropMax) ? DropMax : drop_q[t] + DropW'(1);
      end else if (drop_use_i && (drop_use_tag_i == TagW'(t)) && (drop_q[t] != '0)) begin
        drop_d[t] = drop_q[t] - DropW'(1);
      end else if (retire_q[t]) begin
        drop_d[t] = '0;
      end
    end
  end

  always_comb begin : age_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      age_d[t]    = age_q[t];
      retire_d[t] = limit_on && (drop_q[t] != '0) && (age_q[t] >= limit_i) && !mark_new[t];
      if (mark_new[t] || (drop_q[t] == '0)) begin
        age_d[t] = '0;
      end else if (tick_i && (age_q[t] != TickMax)) begin
        age_d[t] = age_q[t] + TimeoutW'(1);
      end
    end
  end

  always_comb begin : hold_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      hold_d[t] = hold_q[t];
      if ((cpl_b_i && (cpl_b_tag_i == TagW'(t))) || (cpl_r_i && (cpl_r_tag_i == TagW'(t)))) begin
        hold_d[t] = 1'b0;
      end
      if (mark_new[t]) hold_d[t] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : tag_regs
    if (!rst_ni) begin
      dlv_q    <= '0;
      drop_q   <= '0;
      age_q    <= '0;
      retire_q <= '0;
      hold_q   <= '0;
    end else begin
      dlv_q    <= dlv_d;
      drop_q   <= drop_d;
      age_q    <= age_d;
      retire_q <= retire_d;
      hold_q   <= hold_d;
    end
  end

  always_comb begin : tag_outputs
    for (int unsigned t = 0; t < NumTags; t++) begin
      drop_mark_o[t] = (drop_q[t] != '0);
      hold_o[t]      = hold_q[t];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(FireOneHot, fire_onehot, clk_i, rst_ni)
  `ORI_ASSERT(AnswerHeld, (to_valid_o && !to_ready_i) |=> (to_valid_o && $stable(to_tag_o)), clk_i,
              rst_ni)
  // A tag has one direction and at most one timed-out transaction whose answer is pending.
  `ORI_ASSERT(FireOnUnheldTag, fire |-> !hold_q[fire_tag], clk_i, rst_ni)
  // The unpacker never takes a response of a tag in the cycle that tag times out.
  `ORI_ASSERT(NoUseOnFire, (fire && drop_use_i) |-> (drop_use_tag_i != fire_tag), clk_i, rst_ni)
  `ORI_ASSERT(NoCplOnFireB, (fire && cpl_b_i) |-> (cpl_b_tag_i != fire_tag), clk_i, rst_ni)
  `ORI_ASSERT(NoCplOnFireR, (fire && cpl_r_i) |-> (cpl_r_tag_i != fire_tag), clk_i, rst_ni)
  `ORI_ASSERT(WdoneOnValidSlot, wdone_i |-> slot_valid_i[wdone_slot_i], clk_i, rst_ni)

endmodule
