// ori_ni_mi_tags: tag table and outstanding table of the manager interface.
// Tag table, indexed by tag: {direction, AXI ID, destination, local, count, head sequence}. A
// tag is active while its count is nonzero. Two lookup ports (write and read direction)
// compare (direction, ID) against all 16 entries in parallel and return a hit with the hit
// tag, a conflict (active with a different destination: the request must wait), or the lowest
// free tag. Lookups see the table as registered; an allocation or completion in cycle t is seen
// by a lookup in cycle t+1, so requests may issue back to back.
// Outstanding table, Cfg.mi_outstanding slots: {direction, tag, sequence, len, local, W error,
// W done, time stamp, head}; a new transaction takes the lowest free slot and the sequence
// head + count of its tag. Responses name their slot: a completion frees the named slot, which
// is always the oldest of its tag (its sequence equals the tag's head sequence), and advances
// the tag's head. A slot's head flag (oldest of its tag) is a register: set at allocation when
// the tag has nothing else outstanding after this cycle's completions, and set when the slot
// of the preceding sequence of its tag completes, so that no slot reads the head sequence of
// its tag through a multiplexer. Two completion ports (B and R) and one allocation per
// cycle. The timeout unit
// (ori_ni_mi_timeout, inside) keeps the per-slot timers, epochs and delivered-beat counts and
// answers expired or lost slots through the local responder and the same completion ports.
`include "ori_assert.svh"

module ori_ni_mi_tags #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   StampW    = ori_pkg::LatW + 4,
    localparam int unsigned   NumLookup = 2,
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   IdW       = Cfg.axi_id_w,
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   NumSlots  = Cfg.mi_outstanding,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(NumSlots),
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Lookup, indexed by direction (0 write, 1 read), combinational
    input  logic [NumLookup-1:0][   IdW-1:0] lk_id_i,
    input  logic [NumLookup-1:0][ NodeW-1:0] lk_dest_i,
    input  logic [NumLookup-1:0]             lk_local_i,
    output logic [NumLookup-1:0]             lk_hit_o,         // active, same destination
    output logic [NumLookup-1:0]             lk_conflict_o,    // active, other destination
    output logic [NumLookup-1:0][  TagW-1:0] lk_tag_o,         // hit tag, else lowest free
    // Slot availability
    output logic                             slot_avail_o,     // fewer than NumSlots taken
    output logic [    SlotW-1:0]             free_slot_o,      // slot the next issue takes
    output logic [   EpochW-1:0]             free_epoch_o,     // and its epoch
    // Allocation (one transaction), with the result of this cycle's lookup
    input  logic                             alloc_i,
    input  logic                             alloc_dir_i,
    input  logic [      IdW-1:0]             alloc_id_i,
    input  logic [    NodeW-1:0]             alloc_dest_i,
    input  logic                             alloc_local_i,
    input  logic                             alloc_hit_i,
    input  logic [     TagW-1:0]             alloc_tag_i,
    input  logic [     LenW-1:0]             alloc_len_i,
    input  logic [   StampW-1:0]             alloc_stamp_i,
    // W error mark of a write (WLAST mismatch: its B becomes SLVERR); W data all taken
    input  logic                             werr_set_i,
    input  logic [    SlotW-1:0]             werr_slot_i,
    input  logic                             wdone_i,
    input  logic [    SlotW-1:0]             wdone_slot_i,
    // Completion ports, by slot
    input  logic                             cpl_b_i,
    input  logic [    SlotW-1:0]             cpl_b_slot_i,
    output logic                             cpl_b_werr_o,     // W error of that write
    output logic [   StampW-1:0]             cpl_b_stamp_o,
    input  logic                             cpl_r_i,
    input  logic [    SlotW-1:0]             cpl_r_slot_i,
    output logic [   StampW-1:0]             cpl_r_stamp_o,
    // Tag state for the response path, by tag
    output logic [  NumTags-1:0][   IdW-1:0] tag_id_o,
    // Slot state for the response path, by slot
    output logic [ NumSlots-1:0]             slot_valid_o,
    output logic [ NumSlots-1:0]             slot_head_o,      // oldest of its tag
    output logic [ NumSlots-1:0]             slot_net_o,       // toward the network
    output logic [ NumSlots-1:0]             slot_dir_o,
    output logic [ NumSlots-1:0][  TagW-1:0] slot_tag_o,
    output logic [ NumSlots-1:0][  LenW-1:0] slot_len_o,
    output logic [ NumSlots-1:0]             slot_wdone_o,
    output logic [ NumSlots-1:0]             slot_answered_o,
    output logic [ NumSlots-1:0][EpochW-1:0] slot_epoch_o,
    output logic [ NumSlots-1:0][  BeatsW:0] slot_pos_o,
    // Timeout and loss answers (ori_ni_mi_timeout)
    input  logic                             tick_i,
    input  logic [ TimeoutW-1:0]             limit_i,
    input  logic [  NumTags-1:0]             tag_busy_i,
    input  logic [  NumTags-1:0]             lost_req_i,
    input  logic                             r_beat_i,
    input  logic [    SlotW-1:0]             r_beat_slot_i,
    output logic                             to_valid_o,
    input  logic                             to_ready_i,
    output logic                             to_read_o,
    output logic [    SlotW-1:0]             to_slot_o,
    output logic [     TagW-1:0]             to_tag_o,
    output logic [     LenW-1:0]             to_len_o,
    output logic [  NumTags-1:0]             hold_o,
    output logic                             timeout_o,
    output logic                             lost_o,
    // Status
    output logic                             idle_o            // nothing outstanding
);

  localparam int unsigned CntW = $clog2(NumSlots + 1);
  localparam int unsigned SeqW = TagW;  // unique over the at most 16 transactions of one tag
  localparam logic DirRead = 1'b1;
  localparam logic DirWrite = 1'b0;

  `ORI_ASSERT_INIT(SlotsInRange, (NumSlots >= 1) && (NumSlots <= NumTags))
  `ORI_ASSERT_INIT(SeqCoversSlots, NumSlots <= (1 << SeqW))
  `ORI_ASSERT_INIT(SlotFitsField, SlotW <= ori_pkg::SlotW)

  typedef struct packed {
    logic             dir;
    logic [IdW-1:0]   id;
    logic [NodeW-1:0] dest;
    logic             local_rsp;
  } tag_entry_t;

  typedef struct packed {
    logic              dir;
    logic [TagW-1:0]   tag;
    logic [SeqW-1:0]   seq;
    logic [LenW-1:0]   len;
    logic              local_rsp;
    logic              werr;
    logic [StampW-1:0] stamp;
  } slot_entry_t;

  tag_entry_t  [ NumTags-1:0]           tag_q;
  logic        [ NumTags-1:0][CntW-1:0] cnt_q;
  logic        [ NumTags-1:0][CntW-1:0] cnt_d;
  logic        [ NumTags-1:0][SeqW-1:0] head_seq_q;
  logic        [ NumTags-1:0][SeqW-1:0] head_seq_d;
  logic        [ NumTags-1:0]           tag_active;
  slot_entry_t [NumSlots-1:0]           slot_q;
  logic        [NumSlots-1:0]           slot_valid_q;
  logic        [NumSlots-1:0]           slot_valid_d;
  logic        [NumSlots-1:0]           wdone_q;
  logic        [NumSlots-1:0]           wdone_d;
  logic        [NumSlots-1:0]           head_q;
  logic        [NumSlots-1:0]           head_d;

  always_comb begin : tag_state
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_active[t] = (cnt_q[t] != '0);
      tag_id_o[t]   = tag_q[t].id;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Lookup and free tag
  // ------------------------------------------------------------------------------------------
  logic [TagW-1:0] free_tag;

  always_comb begin : free_tag_select
    free_tag = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (!tag_active[t]) free_tag = TagW'(t);
    end
  end

  for (genvar p = 0; p < NumLookup; p++) begin : g_lookup
    localparam logic LookupDir = (p == 1) ? DirRead : DirWrite;
    logic [NumTags-1:0] id_match;
    logic [NumTags-1:0] dest_match;
    logic [   TagW-1:0] match_tag;

    // The destination compare runs per tag beside the ID compare, and the hit selects it as a
    // one-hot AND-OR: no encoded tag index and multiplexer on the path to the hit and conflict.
    always_comb begin : id_compare
      for (int unsigned t = 0; t < NumTags; t++) begin
        id_match[t] = tag_active[t] && (tag_q[t].dir == LookupDir) && (tag_q[t].id == lk_id_i[p]);
        dest_match[t] = (tag_q[t].local_rsp == lk_local_i[p]) &&
            (lk_local_i[p] || (tag_q[t].dest == lk_dest_i[p]));
      end
    end

    // At most one tag holds an active (direction, ID): an OR of the matching indices.
    always_comb begin : match_encode
      match_tag = '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (id_match[t]) match_tag = match_tag | TagW'(t);
      end
    end

    assign lk_hit_o[p]      = |(id_match & dest_match);
    assign lk_conflict_o[p] = |(id_match & ~dest_match);
    assign lk_tag_o[p]      = (|id_match) ? match_tag : free_tag;

    `ORI_ASSERT_ONEHOT0(IdMatchOneHot, id_match, clk_i, rst_ni)
  end

  // ------------------------------------------------------------------------------------------
  // Completion of the named slots. A B and an R completion name different tags (a tag has one
  // direction); the allocation may name either of them.
  // ------------------------------------------------------------------------------------------
  logic [TagW-1:0] cpl_b_tag;
  logic [TagW-1:0] cpl_r_tag;

  logic [SeqW-1:0] cpl_b_next_seq;
  logic [SeqW-1:0] cpl_r_next_seq;

  assign cpl_b_tag      = slot_q[cpl_b_slot_i].tag;
  assign cpl_r_tag      = slot_q[cpl_r_slot_i].tag;
  assign cpl_b_next_seq = slot_q[cpl_b_slot_i].seq + SeqW'(1);
  assign cpl_r_next_seq = slot_q[cpl_r_slot_i].seq + SeqW'(1);
  assign cpl_b_werr_o   = slot_q[cpl_b_slot_i].werr;
  assign cpl_b_stamp_o  = slot_q[cpl_b_slot_i].stamp;
  assign cpl_r_stamp_o  = slot_q[cpl_r_slot_i].stamp;

  always_comb begin : tag_count_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      cnt_d[t]      = cnt_q[t];
      head_seq_d[t] = head_seq_q[t];
      if (alloc_i && (alloc_tag_i == TagW'(t))) cnt_d[t] = cnt_d[t] + CntW'(1);
      if (cpl_b_i && (cpl_b_tag == TagW'(t))) begin
        cnt_d[t]      = cnt_d[t] - CntW'(1);
        head_seq_d[t] = head_seq_d[t] + SeqW'(1);
      end
      if (cpl_r_i && (cpl_r_tag == TagW'(t))) begin
        cnt_d[t]      = cnt_d[t] - CntW'(1);
        head_seq_d[t] = head_seq_d[t] + SeqW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : tag_count_reg
    if (!rst_ni) begin
      cnt_q      <= '0;
      head_seq_q <= '0;
    end else begin
      cnt_q      <= cnt_d;
      head_seq_q <= head_seq_d;
    end
  end

  // A new tag takes the request's (direction, ID, destination); a hit keeps them.
  always_ff @(posedge clk_i) begin : tag_entry_reg
    if (alloc_i && !alloc_hit_i) begin
      tag_q[alloc_tag_i].dir       <= alloc_dir_i;
      tag_q[alloc_tag_i].id        <= alloc_id_i;
      tag_q[alloc_tag_i].dest      <= alloc_dest_i;
      tag_q[alloc_tag_i].local_rsp <= alloc_local_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Slots
  // ------------------------------------------------------------------------------------------
  always_comb begin : free_slot_select
    free_slot_o = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) free_slot_o = SlotW'(s);
    end
    slot_avail_o = !(&slot_valid_q);
  end

  // Head flags. The completed slot is the oldest of its tag, so the slot of the next sequence
  // of that tag (at most one: a tag has at most NumSlots sequences outstanding) becomes the
  // oldest. A new slot is the oldest when its tag has no transaction left after this cycle's
  // completions: a free tag, or one whose only outstanding slot completes in this cycle (a B
  // and an R completion never name the same tag). The new slot is not valid yet, so the
  // completion rule never reaches it.
  logic [CntW-1:0] alloc_cnt;
  logic            alloc_cpl;
  logic            alloc_head;

  assign alloc_cnt = cnt_q[alloc_tag_i];
  assign alloc_cpl  = (cpl_b_i && (cpl_b_tag == alloc_tag_i)) ||
      (cpl_r_i && (cpl_r_tag == alloc_tag_i));
  assign alloc_head = (alloc_cnt == '0) || ((alloc_cnt == CntW'(1)) && alloc_cpl);

  always_comb begin : slot_valid_next
    slot_valid_d = slot_valid_q;
    wdone_d      = wdone_q;
    head_d       = head_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_valid_q[s] &&
          ((cpl_b_i && (slot_q[s].tag == cpl_b_tag) && (slot_q[s].seq == cpl_b_next_seq)) ||
           (cpl_r_i && (slot_q[s].tag == cpl_r_tag) && (slot_q[s].seq == cpl_r_next_seq)))) begin
        head_d[s] = 1'b1;
      end
    end
    if (cpl_b_i) begin
      slot_valid_d[cpl_b_slot_i] = 1'b0;
      head_d[cpl_b_slot_i]       = 1'b0;
    end
    if (cpl_r_i) begin
      slot_valid_d[cpl_r_slot_i] = 1'b0;
      head_d[cpl_r_slot_i]       = 1'b0;
    end
    if (wdone_i) wdone_d[wdone_slot_i] = 1'b1;
    if (alloc_i) begin
      slot_valid_d[free_slot_o] = 1'b1;
      wdone_d[free_slot_o]      = 1'b0;
      head_d[free_slot_o]       = alloc_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_valid_reg
    if (!rst_ni) begin
      slot_valid_q <= '0;
      wdone_q      <= '0;
      head_q       <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      wdone_q      <= wdone_d;
      head_q       <= head_d;
    end
  end

  always_ff @(posedge clk_i) begin : slot_entry_reg
    if (alloc_i) begin
      slot_q[free_slot_o].dir       <= alloc_dir_i;
      slot_q[free_slot_o].tag       <= alloc_tag_i;
      slot_q[free_slot_o].seq       <= head_seq_q[alloc_tag_i] + SeqW'(cnt_q[alloc_tag_i]);
      slot_q[free_slot_o].len       <= alloc_len_i;
      slot_q[free_slot_o].local_rsp <= alloc_local_i;
      slot_q[free_slot_o].werr      <= 1'b0;
      slot_q[free_slot_o].stamp     <= alloc_stamp_i;
    end
    if (werr_set_i) slot_q[werr_slot_i].werr <= 1'b1;
  end

  assign idle_o = !(|slot_valid_q);

  always_comb begin : slot_fields
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_head_o[s] = head_q[s];
      slot_net_o[s]  = !slot_q[s].local_rsp;
      slot_dir_o[s]  = slot_q[s].dir;
      slot_tag_o[s]  = slot_q[s].tag;
      slot_len_o[s]  = slot_q[s].len;
    end
  end

  assign slot_valid_o = slot_valid_q;
  assign slot_wdone_o = wdone_q;

  // ------------------------------------------------------------------------------------------
  // Timeout and loss answers of the slots
  // ------------------------------------------------------------------------------------------
  logic unused_timeout_idle;

  ori_ni_mi_timeout #(
      .Cfg(Cfg)
  ) u_timeout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tick_i),
      .limit_i        (limit_i),
      .alloc_i        (alloc_i),
      .alloc_slot_i   (free_slot_o),
      .alloc_net_i    (!alloc_local_i),
      .alloc_write_i  (alloc_dir_i == DirWrite),
      .alloc_epoch_o  (free_epoch_o),
      .wdone_i        (wdone_i),
      .wdone_slot_i   (wdone_slot_i),
      .slot_valid_i   (slot_valid_q),
      .slot_head_i    (slot_head_o),
      .slot_net_i     (slot_net_o),
      .slot_tag_i     (slot_tag_o),
      .slot_dir_i     (slot_dir_o),
      .slot_len_i     (slot_len_o),
      .slot_answered_o(slot_answered_o),
      .slot_epoch_o   (slot_epoch_o),
      .slot_pos_o     (slot_pos_o),
      .tag_busy_i     (tag_busy_i),
      .lost_req_i     (lost_req_i),
      .r_beat_i       (r_beat_i),
      .r_beat_slot_i  (r_beat_slot_i),
      .to_valid_o     (to_valid_o),
      .to_ready_i     (to_ready_i),
      .to_read_o      (to_read_o),
      .to_slot_o      (to_slot_o),
      .to_tag_o       (to_tag_o),
      .to_len_o       (to_len_o),
      .hold_o         (hold_o),
      .cpl_b_i        (cpl_b_i),
      .cpl_b_tag_i    (cpl_b_tag),
      .cpl_r_i        (cpl_r_i),
      .cpl_r_tag_i    (cpl_r_tag),
      .timeout_o      (timeout_o),
      .lost_o         (lost_o),
      .idle_o         (unused_timeout_idle)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AllocNeedsSlot, alloc_i |-> slot_avail_o, clk_i, rst_ni)
  `ORI_ASSERT(AllocHitOnActive, (alloc_i && alloc_hit_i) |-> tag_active[alloc_tag_i], clk_i, rst_ni)
  `ORI_ASSERT(AllocNewOnFree, (alloc_i && !alloc_hit_i) |-> !tag_active[alloc_tag_i], clk_i, rst_ni)
  logic cpl_b_ok;
  logic cpl_r_ok;

  assign cpl_b_ok = slot_valid_q[cpl_b_slot_i] && slot_head_o[cpl_b_slot_i] &&
      (slot_q[cpl_b_slot_i].dir == DirWrite);
  assign cpl_r_ok = slot_valid_q[cpl_r_slot_i] && slot_head_o[cpl_r_slot_i] &&
      (slot_q[cpl_r_slot_i].dir == DirRead);

  `ORI_ASSERT(CplBOnOldestWrite, cpl_b_i |-> cpl_b_ok, clk_i, rst_ni)
  `ORI_ASSERT(CplROnOldestRead, cpl_r_i |-> cpl_r_ok, clk_i, rst_ni)
  `ORI_ASSERT(CplTagsDiffer, (cpl_b_i && cpl_r_i) |-> (cpl_b_tag != cpl_r_tag), clk_i, rst_ni)
  `ORI_ASSERT(WerrOnValidSlot, werr_set_i |-> slot_valid_q[werr_slot_i], clk_i, rst_ni)

  // The head flag of a valid slot is what the sequences say: its sequence is its tag's head.
  for (genvar s = 0; s < NumSlots; s++) begin : g_head_check
    `ORI_ASSERT(HeadFlagIsHeadSeq,
                slot_valid_q[s] |-> (head_q[s] == (slot_q[s].seq == head_seq_q[slot_q[s].tag])),
                clk_i, rst_ni)
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_cnt_check
    `ORI_ASSERT(CountInRange, cnt_q[t] <= CntW'(NumSlots), clk_i, rst_ni)
  end

endmodule
