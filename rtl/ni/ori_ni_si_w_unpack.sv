// ori_ni_si_w_unpack: W unpacker of the subordinate interface (VC1).
// A W head (source s, slot k, epoch e) is decided against the pending-write store: the entry
// {s, k} and the front of the order FIFO of s (SI specification, "Writes: pending-write store
// and W pairing", rules 1 to 14): pair with its AW (or, for a poisoned head, with the front);
// fill an older front AW whose W packet was lost (len + 1 WSTRB 0 beats, SLVERR; the head
// stays); pop a marker; retire a stale entry; drain the W packet (lost AW, stale W, no MI); or
// wait. One decision per cycle, one-hot. A waiting head is drained after sub_timeout_limit
// ticks (0: never). Pair and fill need a write entry (wr_avail_i) and, for a write that goes to
// the subordinate, AW queue room (aq_avail_i) and room for the whole burst in the W queue
// (w_free_i), so a beat is never refused. A write answered by the SI (blocked_i at the pairing,
// or the fence up during the burst) has its beats dropped.
// After the head: strobe flits (partial set) into a strobe register, then n flits per beat, low
// part first; a beat goes to beat_o with the last flit of its beat, one flit per cycle.
// Errors: a poisoned part or strobe flit zeroes its strobes, a poisoned head every strobe; an
// early tail leads to Fill; flits after the last beat are drained. Each sets err on the last
// beat (B SLVERR) and pulses poison_o; a drained W packet or a retired entry pulses discard_o.
// AXI5 (Axi5): a poisoned data flit poisons its beat (beat_o.poison) instead of zeroing its
// strobes, and needs no SLVERR; beat_o.chk is the beat's WDATACHK, from the checked payload
// (zero data for a fill beat). A poisoned head or strobe flit is handled as without AXI5.
// Latency: head taken in t, AW from the store in t+1, first beat on beat_o in t+1.
`include "ori_assert.svh"

module ori_ni_si_w_unpack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    parameter  type           w_beat_t  = logic,
    parameter  int unsigned   WQDepth   = ori_pkg::MaxBurstBeats + 2,  // W queue entries
    parameter  bit            Axi5      = 1'b0,                        // AXI5 WPOISON, WDATACHK
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   SlotW     = ori_pkg::SlotW,
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW,
    localparam int unsigned   WFreeW    = $clog2(WQDepth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // VC1 ejection
    input  logic                    ej_valid_i,
    output logic                    ej_ready_o,
    input  ni_flit_t                ej_flit_i,
    // Pending-write store: entry {source, slot} and order front of the head's source
    output logic     [   NodeW-1:0] query_src_o,
    output logic     [   SlotW-1:0] query_slot_o,
    input  logic                    query_busy_i,
    input  logic                    query_src_mi_i,
    input  logic                    query_slot_ok_i,
    input  logic                    s_valid_i,
    input  logic     [  EpochW-1:0] s_epoch_i,
    input  logic     [  BeatsW-1:0] s_len_i,
    input  logic                    h_valid_i,
    input  logic                    h_marker_i,
    input  logic                    h_current_i,
    input  logic                    h_stale_i,
    input  logic     [   SlotW-1:0] h_slot_i,
    input  logic     [  BeatsW-1:0] h_len_i,
    output logic                    consume_o,
    output logic     [   SlotW-1:0] consume_slot_o,
    output logic                    pop_o,
    output logic                    retire_o,
    // Write entries and queues; consume_o reserves a write entry
    input  logic                    wr_avail_i,
    input  logic                    aq_avail_i,
    input  logic     [  WFreeW-1:0] w_free_i,
    output logic                    aq_reserve_o,     // the consumed AW goes to the AW queue
    // Fence and quiesce: blocked_i = answered by the SI; fenced_i drops a burst in progress
    input  logic                    blocked_i,
    input  logic                    fenced_i,
    // Timeout timebase: one-cycle tick, SI limit in ticks (0: off)
    input  logic                    timeout_tick_i,
    input  logic     [TimeoutW-1:0] timeout_limit_i,
    // W beats
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output w_beat_t                 beat_o,
    // Events: a burst completed with SLVERR; a W packet drained or a stale entry retired
    output logic                    poison_o,
    output logic                    discard_o,
    // Inside a packet (for idle_o)
    output logic                    busy_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned MaxBeats = ori_pkg::MaxBurstBeats;
  localparam int unsigned FlitsPerBeat = DataW / FlitW;
  localparam int unsigned PartW = ori_pkg::clog2_min1(FlitsPerBeat);
  localparam int unsigned BeatsPerStrbFlit = FlitW / StrbW;
  localparam int unsigned StrbShift = $clog2(BeatsPerStrbFlit);
  localparam int unsigned StrbSlots = MaxBeats / BeatsPerStrbFlit;
  localparam int unsigned StrbIdxW = ori_pkg::clog2_min1(StrbSlots);
  localparam logic [PartW-1:0] LastPart = PartW'(FlitsPerBeat - 1);
  // Grace for a W head whose own AW is not stored while an older AW of its source is (rule
  // 12): NoC cycles at the front before the W's AW is taken as lost. It covers the usual lead
  // of a W packet over its AW, so that a lost W packet is not mistaken for a lost AW.
  localparam int unsigned Grace = 64;
  localparam int unsigned AgeW = $clog2(Grace + 1);
  localparam logic [AgeW-1:0] AgeMax = AgeW'(Grace);

  `ORI_ASSERT_INIT(DataIsFlitMultiple, (DataW >= FlitW) && (DataW == FlitsPerBeat * FlitW))
  `ORI_ASSERT_INIT(FlitsPerBeatPow2, (FlitsPerBeat & (FlitsPerBeat - 1)) == 0)
  `ORI_ASSERT_INIT(StrbFitFlit, (BeatsPerStrbFlit >= 1) && (BeatsPerStrbFlit * StrbW == FlitW))
  `ORI_ASSERT_INIT(HeadFitsFlit, TagW + SlotW + EpochW + BeatsW + 1 + UserW <= FlitW)

  // W head flit payload (AXI network interface specification, "Packet layouts"), least
  // significant field last.
  typedef struct packed {
    logic [UserW-1:0]  user;
    logic              partial;
    logic [BeatsW-1:0] beats_m1;
    logic [EpochW-1:0] epoch;
    logic [SlotW-1:0]  slot;
    logic [TagW-1:0]   tag;
  } w_head_t;

  typedef enum logic [2:0] {
    StHead  = 3'd0,  // waiting for a head flit and its AW
    StStrb  = 3'd1,  // strobe flits
    StData  = 3'd2,  // beat flits
    StFill  = 3'd3,  // packet ended early, or lost: WSTRB 0 beats up to the AW's length
    StDrain = 3'd4   // flits up to the tail are dropped
  } state_e;

  state_e                                  state_d;
  state_e                                  state_q;
  w_head_t                                 head;
  logic                                    take;
  logic                                    head_take;
  logic                                    at_head;  // a head flit waits in StHead
  // Head decision (rules of the SI specification)
  logic                                    h_cur;
  logic                                    h_mark;
  logic                                    h_none;
  logic                                    h_is_k;
  logic                                    s_match;
  logic    [        EpochW-1:0]            epoch_diff;
  logic                                    w_newer;
  logic                                    ok;
  logic                                    r_wait;  // rule 1
  logic                                    r_bad;  // rule 2
  logic                                    p_pair;  // rule 5
  logic                                    p_marker;  // rule 4
  logic                                    c_pair;  // rule 6
  logic                                    c_fill;  // rule 7
  logic                                    c_mpop;  // rule 8
  logic                                    c_retire;  // rule 9
  logic                                    c_stale;  // rule 10
  logic                                    c_mdrain;  // rule 11
  logic                                    c_lost;  // rule 12
  logic                                    waiting;  // rules 3, 13, 14
  logic    [          AgeW-1:0]            front_age_d;
  logic    [          AgeW-1:0]            front_age_q;  // cycles the head has been at the front
  logic                                    use_front;  // the AW issued is the front's
  logic    [        BeatsW-1:0]            iss_len;
  logic                                    room;
  logic                                    hd_pair;
  logic                                    hd_fill;
  logic                                    hd_drain;
  logic    [      TimeoutW-1:0]            wait_cnt_d;
  logic    [      TimeoutW-1:0]            wait_cnt_q;
  logic                                    expired_d;
  logic                                    expired_q;
  // Burst
  logic    [        BeatsW-1:0]            len_q;
  logic    [        BeatsW-1:0]            beat_cnt_d;
  logic    [        BeatsW-1:0]            beat_cnt_q;
  logic    [         PartW-1:0]            part_d;
  logic    [         PartW-1:0]            part_q;
  logic    [      StrbIdxW-1:0]            strb_idx_d;
  logic    [      StrbIdxW-1:0]            strb_idx_q;
  logic    [      StrbIdxW-1:0]            strb_last;
  logic                                    partial_q;  // strobes from the strobe flits
  logic                                    zero_strb_q;  // poisoned head: no lane written
  logic                                    err_d;
  logic                                    err_q;
  logic                                    drop_d;
  logic                                    drop_q;  // beats dropped: answered by the SI
  logic                                    part_poison_d;
  logic                                    part_poison_q;  // a poisoned part in this beat
  logic    [         UserW-1:0]            user_q;
  logic    [     StrbSlots-1:0][FlitW-1:0] strb_q;
  logic    [MaxBeats*StrbW-1:0]            strb_flat;
  logic    [  FlitsPerBeat-1:0][FlitW-1:0] parts_q;
  logic    [         DataW-1:0]            beat_data;
  logic                                    last_part;
  logic                                    last_beat;
  logic                                    beat_offer;  // a beat is due this cycle
  logic                                    beat_go;  // it is pushed or dropped
  logic                                    beat_bad;

  assign head         = w_head_t'(ej_flit_i.payload[$bits(w_head_t)-1:0]);
  assign query_src_o  = ej_flit_i.node;
  assign query_slot_o = head.slot;
  assign last_part    = (part_q == LastPart);
  assign last_beat    = (beat_cnt_q == len_q);
  assign strb_last    = StrbIdxW'(len_q >> StrbShift);
  assign take         = ej_valid_i && ej_ready_o;
  assign head_take    = take && (state_q == StHead);
  assign at_head      = ej_valid_i && (state_q == StHead);
  assign strb_flat    = strb_q;
  assign busy_o       = (state_q != StHead);

  // ------------------------------------------------------------------------------------------
  // Head decision. S = store entry {source, slot of the head}, H = order front of the source.
  // A poisoned head has no trusted slot or epoch: it is decided against H alone.
  // ------------------------------------------------------------------------------------------
  assign h_cur        = h_valid_i && h_current_i;
  assign h_mark       = h_valid_i && h_marker_i;
  assign h_none       = !h_valid_i;
  assign h_is_k       = h_cur && (h_slot_i == head.slot);
  assign s_match      = s_valid_i && (s_epoch_i == head.epoch);
  // The W's epoch against the entry's, modulo 2^EpochW: in the lower half (not 0) it is newer.
  assign epoch_diff   = head.epoch - s_epoch_i;
  assign w_newer      = !epoch_diff[EpochW-1] && (epoch_diff != '0);

  assign r_wait       = query_busy_i || h_stale_i;
  assign r_bad        = !query_src_mi_i || (!ej_flit_i.poison && !query_slot_ok_i);
  assign ok           = !r_wait && !r_bad;

  always_comb begin : rules
    p_marker = 1'b0;
    p_pair   = 1'b0;
    c_pair   = 1'b0;
    c_fill   = 1'b0;
    c_mpop   = 1'b0;
    c_retire = 1'b0;
    c_stale  = 1'b0;
    c_mdrain = 1'b0;
    c_lost   = 1'b0;
    waiting  = 1'b0;
    if (ok && ej_flit_i.poison) begin
      p_marker = h_mark;
      p_pair   = h_cur;
      waiting  = h_none;
    end else if (ok) begin
      c_pair   = s_match && (h_none || h_is_k);
      c_fill   = s_match && h_cur && !h_is_k;
      c_mpop   = s_match && h_mark;
      c_retire = s_valid_i && !s_match && w_newer;
      c_stale  = s_valid_i && !s_match && !w_newer;
      c_mdrain = !s_valid_i && h_mark;
      c_lost   = !s_valid_i && h_cur && (front_age_q == AgeMax);
      waiting  = !s_valid_i && !h_mark && !c_lost;
    end
  end

  assign use_front = p_pair || c_fill;
  assign iss_len = use_front ? h_len_i : s_len_i;
  assign room = wr_avail_i && (blocked_i || (aq_avail_i && (w_free_i > WFreeW'(iss_len))));
  assign hd_pair = at_head && (p_pair || c_pair) && room;
  assign hd_fill = at_head && c_fill && room;
  assign hd_drain  = at_head &&
      ((!r_wait && r_bad) || p_marker || c_stale || c_mdrain || c_lost || (waiting && expired_q));

  assign consume_o = hd_pair || hd_fill;
  assign consume_slot_o = use_front ? h_slot_i : head.slot;
  assign pop_o          = (hd_pair && (p_pair || h_is_k)) || hd_fill ||
      (at_head && (p_marker || c_mpop || c_mdrain));
  assign retire_o = at_head && c_retire;
  assign aq_reserve_o = consume_o && !blocked_i;
  assign discard_o = hd_drain || retire_o;

  // ------------------------------------------------------------------------------------------
  // Wait for a missing AW: ticks are counted while the head waits under rules 3 and 14; the
  // count restarts with every head. The limit compare is registered (expired_q), off the
  // ej_ready path.
  // ------------------------------------------------------------------------------------------
  always_comb begin : wait_next
    // Cycles the head has been at the front, saturating at the grace of rule 12.
    front_age_d = front_age_q;
    if (!at_head || head_take) begin
      front_age_d = '0;
    end else if (front_age_q != AgeMax) begin
      front_age_d = front_age_q + 1'b1;
    end
    wait_cnt_d = wait_cnt_q;
    if (!(at_head && waiting) || head_take) begin
      wait_cnt_d = '0;
    end else if (timeout_tick_i && (wait_cnt_q != '1)) begin
      wait_cnt_d = wait_cnt_q + 1'b1;
    end
    expired_d = at_head && waiting && !head_take && (timeout_limit_i != '0) &&
        (wait_cnt_q >= timeout_limit_i);
  end

  // ------------------------------------------------------------------------------------------
  // Flit handshake
  // ------------------------------------------------------------------------------------------
  always_comb begin : ready_select
    unique case (state_q)
      StHead:  ej_ready_o = hd_pair || hd_drain;
      StData:  ej_ready_o = !last_part || beat_ready_i || drop_q;
      StFill:  ej_ready_o = 1'b0;
      default: ej_ready_o = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Beat output: a data beat with the last part of its flits, or a fill beat
  // ------------------------------------------------------------------------------------------
  always_comb begin : beat_data_build
    for (int unsigned p = 0; p < FlitsPerBeat; p++) begin
      beat_data[p*FlitW+:FlitW] = (PartW'(p) == LastPart) ? ej_flit_i.payload : parts_q[p];
    end
  end

  // A poisoned data part: without AXI5 the beat is written with WSTRB 0 (SLVERR); with it the
  // beat keeps its strobes and goes out with WPOISON.
  logic                         data_poison;
  logic [$bits(beat_o.chk)-1:0] beat_chk;

  assign data_poison = part_poison_q || ej_flit_i.poison;
  assign beat_bad    = zero_strb_q || (data_poison && !Axi5);

  if (Axi5) begin : g_w_chk
    ori_byte_parity_gen #(
        .Width(Cfg.axi_data_w)
    ) u_w_chk (
        .data_i((state_q == StData) ? beat_data : '0),
        .chk_o (beat_chk)
    );
  end else begin : g_no_w_chk
    assign beat_chk = '0;
  end

  always_comb begin : beat_build
    beat_offer  = 1'b0;
    beat_o      = '0;
    beat_o.user = user_q;
    beat_o.last = last_beat;
    beat_o.chk  = beat_chk;
    if (state_q == StData) begin
      beat_o.poison = Axi5 && data_poison;
      beat_offer    = ej_valid_i && last_part;
      beat_o.data   = beat_data;
      beat_o.strb   = beat_bad ? '0 : (partial_q ? strb_flat[beat_cnt_q*StrbW+:StrbW] : '1);
      // Last beat: an earlier error, this beat's poison, or flits left after it.
      beat_o.err    = err_q || beat_bad || !ej_flit_i.tail;
    end else if (state_q == StFill) begin
      beat_offer = 1'b1;
      beat_o.err = 1'b1;
    end
  end

  // A dropped burst (answered by the SI) goes through the same states without pushing beats.
  assign beat_valid_o = beat_offer && !drop_q;
  assign beat_go      = beat_offer && (drop_q || beat_ready_i);
  assign poison_o     = beat_valid_o && beat_ready_i && beat_o.last && beat_o.err;

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  always_comb begin : state_next
    state_d = state_q;
    unique case (state_q)
      StHead: begin
        if (at_head && hd_fill) state_d = StFill;
        else if (head_take && !hd_pair) state_d = ej_flit_i.tail ? StHead : StDrain;
        else if (head_take && ej_flit_i.tail) state_d = StFill;
        else if (head_take && head.partial && !ej_flit_i.poison) state_d = StStrb;
        else if (head_take) state_d = StData;
      end
      StStrb: begin
        if (take && ej_flit_i.tail) state_d = StFill;
        else if (take && (strb_idx_q == strb_last)) state_d = StData;
      end
      StData: begin
        if (beat_go && last_beat) state_d = ej_flit_i.tail ? StHead : StDrain;
        else if (take && ej_flit_i.tail) state_d = StFill;
      end
      StFill: begin
        if (beat_go && last_beat) state_d = StHead;
      end
      StDrain: begin
        if (take && ej_flit_i.tail) state_d = StHead;
      end
      default: state_d = StHead;
    endcase
  end

  // Beat, part and strobe-flit counters; burst error.
  always_comb begin : count_next
    beat_cnt_d    = beat_cnt_q;
    part_d        = part_q;
    strb_idx_d    = strb_idx_q;
    err_d         = err_q;
    part_poison_d = part_poison_q;
    drop_d        = drop_q || fenced_i;
    if (consume_o) begin
      beat_cnt_d    = '0;
      part_d        = '0;
      strb_idx_d    = '0;
      part_poison_d = 1'b0;
      // A lost W packet, a poisoned head, a head that is also the tail, or a beat count that
      // disagrees with the AW: the burst is answered SLVERR.
      err_d         = hd_fill || ej_flit_i.poison || ej_flit_i.tail || (head.beats_m1 != iss_len);
      drop_d        = blocked_i;
    end else if (state_q == StStrb && take) begin
      strb_idx_d = strb_idx_q + 1'b1;
      err_d      = err_q || ej_flit_i.poison || ej_flit_i.tail;
    end else if (state_q == StData && take) begin
      part_d = last_part ? '0 : part_q + 1'b1;
      part_poison_d = !last_part && (part_poison_q || ej_flit_i.poison);
      err_d = err_q || (ej_flit_i.poison && !Axi5) || (ej_flit_i.tail && !(last_part && last_beat));
      if (last_part) beat_cnt_d = beat_cnt_q + 1'b1;
    end else if (state_q == StFill && beat_go) begin
      beat_cnt_d = beat_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      state_q       <= StHead;
      beat_cnt_q    <= '0;
      part_q        <= '0;
      strb_idx_q    <= '0;
      err_q         <= 1'b0;
      part_poison_q <= 1'b0;
      drop_q        <= 1'b0;
      front_age_q   <= '0;
      wait_cnt_q    <= '0;
      expired_q     <= 1'b0;
    end else begin
      state_q       <= state_d;
      beat_cnt_q    <= beat_cnt_d;
      part_q        <= part_d;
      strb_idx_q    <= strb_idx_d;
      err_q         <= err_d;
      part_poison_q <= part_poison_d;
      drop_q        <= drop_d;
      front_age_q   <= front_age_d;
      wait_cnt_q    <= wait_cnt_d;
      expired_q     <= expired_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Burst fields (datapath, loaded when an AW is paired or filled)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : burst_reg
    if (consume_o) begin
      len_q       <= iss_len;
      partial_q   <= head.partial && !ej_flit_i.poison;
      zero_strb_q <= ej_flit_i.poison;
      user_q      <= (ej_flit_i.poison || hd_fill) ? '0 : head.user;
    end
  end

  // Strobe flits: flit k holds the strobes of beats k * BeatsPerStrbFlit and on. A poisoned
  // strobe flit writes zeros, so its beats write no lane.
  always_ff @(posedge clk_i) begin : strb_reg
    for (int unsigned k = 0; k < StrbSlots; k++) begin
      if (state_q == StStrb && take && strb_idx_q == StrbIdxW'(k)) begin
        strb_q[k] <= ej_flit_i.poison ? '0 : ej_flit_i.payload;
      end
    end
  end

  // Low parts of a beat wider than a flit.
  always_ff @(posedge clk_i) begin : parts_reg
    for (int unsigned p = 0; p < FlitsPerBeat; p++) begin
      if (state_q == StData && take && part_q == PartW'(p) && !last_part) begin
        parts_q[p] <= ej_flit_i.payload;
      end
    end
  end

  logic unused_head_tag;
  assign unused_head_tag = ^head.tag;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(HeadInHeadState, (ej_valid_i && state_q == StHead) |-> ej_flit_i.head, clk_i, rst_ni)
  `ORI_ASSERT(NoHeadInPacket,
              (ej_valid_i && state_q inside {StStrb, StData, StDrain}) |-> !ej_flit_i.head, clk_i,
              rst_ni)
  `ORI_ASSERT(BeatHeldStable, (beat_valid_o && !beat_ready_i) |=> beat_valid_o, clk_i, rst_ni)
  // Room for the whole burst was reserved when its AW was paired: no beat waits on WREADY.
  `ORI_ASSERT(BeatRoomReserved, beat_valid_o |-> beat_ready_i, clk_i, rst_ni)
  `ORI_ASSERT(StateLegal, state_q inside {StHead, StStrb, StData, StFill, StDrain}, clk_i, rst_ni)
  // Exactly one rule applies to a head flit; pair, fill and drain exclude each other.
  `ORI_ASSERT(HeadOneRule, at_head |-> $onehot({r_wait, !r_wait && r_bad, p_marker, p_pair, c_pair,
                                                c_fill, c_mpop, c_retire, c_stale, c_mdrain,
                                                c_lost, waiting}), clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(HeadOneAction, {hd_pair, hd_fill, hd_drain, retire_o}, clk_i, rst_ni)
  `ORI_ASSERT(NoActionInWait, (at_head && r_wait) |-> !(consume_o || pop_o || retire_o || take),
              clk_i, rst_ni)

endmodule
