// ori_ni_mi_tags: tag table and outstanding table of the manager interface.
// Tag table, indexed by tag: {direction, AXI ID, destination, local, count, head sequence}. A
// tag is active while its count is nonzero. Two lookup ports (write and read direction)
// compare (direction, ID) against all 16 entries in parallel and return a hit with the hit
// tag, a conflict (active with a different destination: the request must wait), or the lowest
// free tag. Lookups see the table as registered; an allocation or completion in cycle t is seen
// by a lookup in cycle t+1, so requests may issue back to back.
// Outstanding table, Cfg.mi_outstanding slots: {direction, tag, sequence, len, W error}; a new
// transaction takes the lowest free slot and the sequence head + count of its tag. Per tag,
// responses complete in order: a completion of tag t frees the slot whose sequence equals the
// tag's head sequence (parallel compare of the slots) and advances it. Two completion ports
// (B and R: one write and one read tag) and one allocation per cycle. The timeout unit
// (ori_ni_mi_timeout) watches the slots, with a flag for the oldest transaction of each tag;
// its local answer completes through the same ports.
`include "ori_assert.svh"

module ori_ni_mi_tags #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumLookup = 2,
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   IdW       = Cfg.axi_id_w,
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   NumSlots  = Cfg.mi_outstanding,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(NumSlots),
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Lookup, indexed by direction (0 write, 1 read), combinational
    input  logic [NumLookup-1:0][  IdW-1:0] lk_id_i,
    input  logic [NumLookup-1:0][NodeW-1:0] lk_dest_i,
    input  logic [NumLookup-1:0]            lk_local_i,
    output logic [NumLookup-1:0]            lk_hit_o,        // active, same destination
    output logic [NumLookup-1:0]            lk_conflict_o,   // active, other destination
    output logic [NumLookup-1:0][ TagW-1:0] lk_tag_o,        // hit tag, else lowest free tag
    // Slot availability
    output logic                            slot_avail_o,    // fewer than NumSlots outstanding
    output logic [    SlotW-1:0]            free_slot_o,     // slot the next allocation takes
    // Allocation (one transaction), with the result of this cycle's lookup
    input  logic                            alloc_i,
    input  logic                            alloc_dir_i,
    input  logic [      IdW-1:0]            alloc_id_i,
    input  logic [    NodeW-1:0]            alloc_dest_i,
    input  logic                            alloc_local_i,
    input  logic                            alloc_hit_i,
    input  logic [     TagW-1:0]            alloc_tag_i,
    input  logic [     LenW-1:0]            alloc_len_i,
    // W error mark of a write transaction (WLAST mismatch: its B becomes SLVERR)
    input  logic                            werr_set_i,
    input  logic [    SlotW-1:0]            werr_slot_i,
    // Completion ports: the oldest transaction of the tag completes
    input  logic                            cpl_b_i,
    input  logic [     TagW-1:0]            cpl_b_tag_i,
    output logic                            cpl_b_werr_o,    // W error of that write
    input  logic                            cpl_r_i,
    input  logic [     TagW-1:0]            cpl_r_tag_i,
    // Tag state for the response path, by tag
    output logic [  NumTags-1:0]            tag_active_o,
    output logic [  NumTags-1:0]            tag_dir_o,
    output logic [  NumTags-1:0]            tag_local_o,
    output logic [  NumTags-1:0][  IdW-1:0] tag_id_o,
    // Timeout (ori_ni_mi_timeout): timebase, W done, unpacker state, local answer, drop marks
    input  logic                            tick_i,
    input  logic [ TimeoutW-1:0]            limit_i,
    input  logic                            wdone_i,
    input  logic [    SlotW-1:0]            wdone_slot_i,
    input  logic [  NumTags-1:0]            tag_busy_i,
    input  logic                            r_beat_i,
    input  logic [     TagW-1:0]            r_beat_tag_i,
    input  logic                            r_beat_last_i,
    output logic                            to_valid_o,
    input  logic                            to_ready_i,
    output logic                            to_read_o,
    output logic [     TagW-1:0]            to_tag_o,
    output logic [     LenW-1:0]            to_len_o,
    output logic [  NumTags-1:0]            drop_mark_o,
    input  logic                            drop_use_i,
    input  logic [     TagW-1:0]            drop_use_tag_i,
    output logic [  NumTags-1:0]            hold_o,
    output logic                            timeout_o,
    // Status
    output logic                            idle_o           // nothing outstanding
);

  localparam int unsigned CntW = $clog2(NumSlots + 1);
  localparam int unsigned SeqW = TagW;  // unique over the at most 16 transactions of one tag
  localparam logic DirRead = 1'b1;
  localparam logic DirWrite = 1'b0;

  `ORI_ASSERT_INIT(SlotsInRange, (NumSlots >= 1) && (NumSlots <= NumTags))
  `ORI_ASSERT_INIT(SeqCoversSlots, NumSlots <= (1 << SeqW))

  typedef struct packed {
    logic             dir;
    logic [IdW-1:0]   id;
    logic [NodeW-1:0] dest;
    logic             local_rsp;
  } tag_entry_t;

  typedef struct packed {
    logic            dir;
    logic [TagW-1:0] tag;
    logic [SeqW-1:0] seq;
    logic [LenW-1:0] len;
    logic            werr;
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

  always_comb begin : tag_state
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_active[t]   = (cnt_q[t] != '0);
      tag_active_o[t] = tag_active[t];
      tag_dir_o[t]    = tag_q[t].dir;
      tag_local_o[t]  = tag_q[t].local_rsp;
      tag_id_o[t]     = tag_q[t].id;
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
    logic [   TagW-1:0] match_tag;
    logic               same_dest;

    always_comb begin : id_compare
      for (int unsigned t = 0; t < NumTags; t++) begin
        id_match[t] = tag_active[t] && (tag_q[t].dir == LookupDir) && (tag_q[t].id == lk_id_i[p]);
      end
    end

    // At most one tag holds an active (direction, ID): an OR of the matching indices.
    always_comb begin : match_encode
      match_tag = '0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (id_match[t]) match_tag = match_tag | TagW'(t);
      end
      same_dest = (tag_q[match_tag].local_rsp == lk_local_i[p]) &&
          (lk_local_i[p] || (tag_q[match_tag].dest == lk_dest_i[p]));
    end

    assign lk_hit_o[p]      = (|id_match) && same_dest;
    assign lk_conflict_o[p] = (|id_match) && !same_dest;
    assign lk_tag_o[p]      = (|id_match) ? match_tag : free_tag;

    `ORI_ASSERT_ONEHOT0(IdMatchOneHot, id_match, clk_i, rst_ni)
  end

  // ------------------------------------------------------------------------------------------
  // Completion: the slot holding the head sequence of the completing tag
  // ------------------------------------------------------------------------------------------
  logic [NumSlots-1:0] cpl_b_slot;
  logic [NumSlots-1:0] cpl_r_slot;

  always_comb begin : completion_match
    for (int unsigned s = 0; s < NumSlots; s++) begin
      cpl_b_slot[s] = cpl_b_i && slot_valid_q[s] && (slot_q[s].dir == DirWrite) &&
          (slot_q[s].tag == cpl_b_tag_i) && (slot_q[s].seq == head_seq_q[cpl_b_tag_i]);
      cpl_r_slot[s] = cpl_r_i && slot_valid_q[s] && (slot_q[s].dir == DirRead) &&
          (slot_q[s].tag == cpl_r_tag_i) && (slot_q[s].seq == head_seq_q[cpl_r_tag_i]);
    end
  end

  always_comb begin : werr_select
    cpl_b_werr_o = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      cpl_b_werr_o = cpl_b_werr_o || (cpl_b_slot[s] && slot_q[s].werr);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tag counts and head sequences. A B and an R completion name different tags (a tag has one
  // direction); the allocation may name either of them.
  // ------------------------------------------------------------------------------------------
  always_comb begin : tag_count_next
    for (int unsigned t = 0; t < NumTags; t++) begin
      cnt_d[t]      = cnt_q[t];
      head_seq_d[t] = head_seq_q[t];
      if (alloc_i && (alloc_tag_i == TagW'(t))) cnt_d[t] = cnt_d[t] + CntW'(1);
      if (cpl_b_i && (cpl_b_tag_i == TagW'(t))) begin
        cnt_d[t]      = cnt_d[t] - CntW'(1);
        head_seq_d[t] = head_seq_d[t] + SeqW'(1);
      end
      if (cpl_r_i && (cpl_r_tag_i == TagW'(t))) begin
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

  always_comb begin : slot_valid_next
    slot_valid_d = slot_valid_q & ~cpl_b_slot & ~cpl_r_slot;
    if (alloc_i) slot_valid_d[free_slot_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_valid_reg
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : slot_entry_reg
    if (alloc_i) begin
      slot_q[free_slot_o].dir  <= alloc_dir_i;
      slot_q[free_slot_o].tag  <= alloc_tag_i;
      slot_q[free_slot_o].seq  <= head_seq_q[alloc_tag_i] + SeqW'(cnt_q[alloc_tag_i]);
      slot_q[free_slot_o].len  <= alloc_len_i;
      slot_q[free_slot_o].werr <= 1'b0;
    end
    if (werr_set_i) slot_q[werr_slot_i].werr <= 1'b1;
  end

  assign idle_o = !(|slot_valid_q);

  // ------------------------------------------------------------------------------------------
  // Timeout of the slots
  // ------------------------------------------------------------------------------------------
  logic [NumSlots-1:0]           slot_head;
  logic [NumSlots-1:0][TagW-1:0] slot_tag;
  logic [NumSlots-1:0]           slot_dir;
  logic [NumSlots-1:0][LenW-1:0] slot_len;

  always_comb begin : slot_fields
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_head[s] = (slot_q[s].seq == head_seq_q[slot_q[s].tag]);
      slot_tag[s]  = slot_q[s].tag;
      slot_dir[s]  = slot_q[s].dir;
      slot_len[s]  = slot_q[s].len;
    end
  end

  ori_ni_mi_timeout #(
      .Cfg(Cfg)
  ) u_timeout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .limit_i       (limit_i),
      .alloc_i       (alloc_i),
      .alloc_slot_i  (free_slot_o),
      .alloc_net_i   (!alloc_local_i),
      .alloc_write_i (alloc_dir_i == DirWrite),
      .wdone_i       (wdone_i),
      .wdone_slot_i  (wdone_slot_i),
      .slot_valid_i  (slot_valid_q),
      .slot_head_i   (slot_head),
      .slot_tag_i    (slot_tag),
      .slot_dir_i    (slot_dir),
      .slot_len_i    (slot_len),
      .tag_busy_i    (tag_busy_i),
      .r_beat_i      (r_beat_i),
      .r_beat_tag_i  (r_beat_tag_i),
      .r_beat_last_i (r_beat_last_i),
      .to_valid_o    (to_valid_o),
      .to_ready_i    (to_ready_i),
      .to_read_o     (to_read_o),
      .to_tag_o      (to_tag_o),
      .to_len_o      (to_len_o),
      .drop_mark_o   (drop_mark_o),
      .drop_use_i    (drop_use_i),
      .drop_use_tag_i(drop_use_tag_i),
      .hold_o        (hold_o),
      .cpl_b_i       (cpl_b_i),
      .cpl_b_tag_i   (cpl_b_tag_i),
      .cpl_r_i       (cpl_r_i),
      .cpl_r_tag_i   (cpl_r_tag_i),
      .timeout_o     (timeout_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AllocNeedsSlot, alloc_i |-> slot_avail_o, clk_i, rst_ni)
  `ORI_ASSERT(AllocHitOnActive, (alloc_i && alloc_hit_i) |-> tag_active[alloc_tag_i], clk_i, rst_ni)
  `ORI_ASSERT(AllocNewOnFree, (alloc_i && !alloc_hit_i) |-> !tag_active[alloc_tag_i], clk_i, rst_ni)
  `ORI_ASSERT(CplBOnActiveWrite,
              cpl_b_i |-> (tag_active[cpl_b_tag_i] && (tag_q[cpl_b_tag_i].dir == DirWrite)), clk_i,
              rst_ni)
  `ORI_ASSERT(CplROnActiveRead,
              cpl_r_i |-> (tag_active[cpl_r_tag_i] && (tag_q[cpl_r_tag_i].dir == DirRead)), clk_i,
              rst_ni)
  `ORI_ASSERT(CplBFindsOneSlot, cpl_b_i |-> $onehot(cpl_b_slot), clk_i, rst_ni)
  `ORI_ASSERT(CplRFindsOneSlot, cpl_r_i |-> $onehot(cpl_r_slot), clk_i, rst_ni)
  `ORI_ASSERT(WerrOnValidSlot, werr_set_i |-> slot_valid_q[werr_slot_i], clk_i, rst_ni)

  for (genvar t = 0; t < NumTags; t++) begin : g_cnt_check
    `ORI_ASSERT(CountInRange, cnt_q[t] <= CntW'(NumSlots), clk_i, rst_ni)
  end

endmodule
