// ori_ni_si_w_unpack: W unpacker of the subordinate interface (VC1).
// A W head is compared with the oldest pending AW of its source (ori_ni_si_wstore) by write
// sequence number, d = (W.wseq - AW.wseq) mod 16: d = 0 (or a poisoned head, whose wseq is
// unknown) pairs them; d in 1..7 means the AW's W packet was lost: the AW is issued with len + 1
// WSTRB 0 beats (state Fill, SLVERR) and the head stays; d in 8..15 means the W's AW was lost:
// the W is drained. A head waits at the front of VC1 while its source has no pending AW; after
// timeout_limit_i ticks of waiting (0: never), or at once for a source that is no MI, it is
// drained. A discard-marked AW drains its W packet and issues nothing.
// An AW is paired or filled only when a write slot is free (slot_avail_i) and the W queue has
// room for its whole burst (w_free_i), so a beat is never refused and VC1 never waits on WREADY.
// After the head: strobe flits (partial set) into a strobe register, then n flits per beat, low
// part first; a beat goes to beat_o with the last flit of its beat, one flit per cycle.
// Errors: a poisoned part or strobe flit zeroes its strobes, a poisoned head every strobe; an
// early tail leads to Fill; flits after the last beat are drained. Each sets err on the last
// beat (B SLVERR) and pulses poison_o; a drained W packet pulses discard_o.
// Latency: head taken in t, first beat on beat_o in t+1. Handshake: ej valid/ready.
`include "ori_assert.svh"

module ori_ni_si_w_unpack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    parameter  type           w_beat_t  = logic,
    parameter  int unsigned   WQDepth   = ori_pkg::MaxBurstBeats + 2,  // W queue entries
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   WseqW     = ori_pkg::WseqW,
    localparam int unsigned   TimeoutW  = ori_pkg::TimeoutW,
    localparam int unsigned   WFreeW    = $clog2(WQDepth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // VC1 ejection
    input  logic                    ej_valid_i,
    output logic                    ej_ready_o,
    input  ni_flit_t                ej_flit_i,
    // Pending-write store: oldest AW of the head flit's source
    output logic     [   NodeW-1:0] query_src_o,
    input  logic                    query_src_mi_i,
    input  logic                    query_avail_i,
    input  logic     [  BeatsW-1:0] query_len_i,
    input  logic     [   WseqW-1:0] query_wseq_i,
    input  logic                    query_discard_i,
    output logic                    pop_o,
    // Write slots (match_o takes one) and free entries of the W queue
    output logic                    match_o,
    input  logic                    slot_avail_i,
    input  logic     [  WFreeW-1:0] w_free_i,
    // Timeout timebase: one-cycle tick, limit in ticks (0: off)
    input  logic                    timeout_tick_i,
    input  logic     [TimeoutW-1:0] timeout_limit_i,
    // W beats
    output logic                    beat_valid_o,
    input  logic                    beat_ready_i,
    output w_beat_t                 beat_o,
    // Events: a burst completed with SLVERR; a W packet drained without its AW
    output logic                    poison_o,
    output logic                    discard_o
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

  `ORI_ASSERT_INIT(DataIsFlitMultiple, (DataW >= FlitW) && (DataW == FlitsPerBeat * FlitW))
  `ORI_ASSERT_INIT(FlitsPerBeatPow2, (FlitsPerBeat & (FlitsPerBeat - 1)) == 0)
  `ORI_ASSERT_INIT(StrbFitFlit, (BeatsPerStrbFlit >= 1) && (BeatsPerStrbFlit * StrbW == FlitW))
  `ORI_ASSERT_INIT(HeadFitsFlit, TagW + BeatsW + 1 + WseqW + UserW <= FlitW)

  // W head flit payload, least significant field last.
  typedef struct packed {
    logic [UserW-1:0]  user;
    logic [WseqW-1:0]  wseq;
    logic              partial;
    logic [BeatsW-1:0] beats_m1;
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
  logic    [         WseqW-1:0]            wseq_diff;
  logic                                    seq_newer;  // d in 1..7: the AW's W was lost
  logic                                    seq_older;  // d in 8..15: the W's AW was lost
  logic                                    aw_ok;  // pending AW without the discard mark
  logic                                    room;  // write slot and W queue room for len + 1
  logic                                    hd_pair;
  logic                                    hd_fill;
  logic                                    hd_mark;
  logic                                    hd_lost_aw;
  logic                                    hd_orphan;
  logic                                    wait_aw;
  logic    [      TimeoutW-1:0]            wait_cnt_d;
  logic    [      TimeoutW-1:0]            wait_cnt_q;
  logic                                    expired_d;
  logic                                    expired_q;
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
  logic                                    part_poison_d;
  logic                                    part_poison_q;  // a poisoned part in this beat
  logic    [         UserW-1:0]            user_q;
  logic    [     StrbSlots-1:0][FlitW-1:0] strb_q;
  logic    [MaxBeats*StrbW-1:0]            strb_flat;
  logic    [  FlitsPerBeat-1:0][FlitW-1:0] parts_q;
  logic    [         DataW-1:0]            beat_data;
  logic                                    last_part;
  logic                                    last_beat;
  logic                                    beat_push;
  logic                                    beat_bad;

  assign head        = w_head_t'(ej_flit_i.payload[$bits(w_head_t)-1:0]);
  assign query_src_o = ej_flit_i.node;
  assign last_part   = (part_q == LastPart);
  assign last_beat   = (beat_cnt_q == len_q);
  assign strb_last   = StrbIdxW'(len_q >> StrbShift);
  assign take        = ej_valid_i && ej_ready_o;
  assign head_take   = take && (state_q == StHead);
  assign at_head     = ej_valid_i && (state_q == StHead);
  assign strb_flat   = strb_q;

  // ------------------------------------------------------------------------------------------
  // Head decision. The sequence compare is a 4-bit subtract of the head's wseq and the side
  // flop of the source's oldest AW; a poisoned head has no trusted wseq and is paired.
  // ------------------------------------------------------------------------------------------
  assign wseq_diff   = head.wseq - query_wseq_i;
  assign seq_older   = wseq_diff[WseqW-1];
  assign seq_newer   = !seq_older && (wseq_diff != '0);
  assign aw_ok       = query_avail_i && !query_discard_i;
  assign room        = slot_avail_i && (w_free_i > WFreeW'(query_len_i));

  assign hd_pair     = aw_ok && room && (ej_flit_i.poison || (wseq_diff == '0));
  assign hd_fill     = aw_ok && room && !ej_flit_i.poison && seq_newer;
  assign hd_mark     = query_avail_i && query_discard_i;
  assign hd_lost_aw  = aw_ok && !ej_flit_i.poison && seq_older;
  assign hd_orphan   = !query_avail_i && (!query_src_mi_i || expired_q);

  // ------------------------------------------------------------------------------------------
  // Wait for a missing AW: ticks are counted while the head's source has no pending AW; the
  // count restarts with every head. The limit compare is registered (expired_q), off the
  // ej_ready path.
  // ------------------------------------------------------------------------------------------
  assign wait_aw     = at_head && !query_avail_i && query_src_mi_i;

  always_comb begin : wait_next
    wait_cnt_d = wait_cnt_q;
    if (!wait_aw || head_take) begin
      wait_cnt_d = '0;
    end else if (timeout_tick_i && (wait_cnt_q != '1)) begin
      wait_cnt_d = wait_cnt_q + 1'b1;
    end
    expired_d = wait_aw && !head_take && (timeout_limit_i != '0) && (wait_cnt_q >= timeout_limit_i);
  end

  // ------------------------------------------------------------------------------------------
  // Flit handshake, store pop, slot and events
  // ------------------------------------------------------------------------------------------
  always_comb begin : ready_select
    unique case (state_q)
      StHead:  ej_ready_o = hd_pair || hd_mark || hd_lost_aw || hd_orphan;
      StData:  ej_ready_o = !last_part || beat_ready_i;
      StFill:  ej_ready_o = 1'b0;
      default: ej_ready_o = 1'b1;
    endcase
  end

  assign pop_o     = at_head && (hd_pair || hd_fill || hd_mark);
  assign match_o   = at_head && (hd_pair || hd_fill);
  assign discard_o = at_head && (hd_lost_aw || hd_orphan);

  // ------------------------------------------------------------------------------------------
  // Beat output: a data beat with the last part of its flits, or a fill beat
  // ------------------------------------------------------------------------------------------
  always_comb begin : beat_data_build
    for (int unsigned p = 0; p < FlitsPerBeat; p++) begin
      beat_data[p*FlitW+:FlitW] = (PartW'(p) == LastPart) ? ej_flit_i.payload : parts_q[p];
    end
  end

  assign beat_bad = zero_strb_q || part_poison_q || ej_flit_i.poison;

  always_comb begin : beat_build
    beat_valid_o = 1'b0;
    beat_o       = '0;
    beat_o.user  = user_q;
    beat_o.last  = last_beat;
    if (state_q == StData) begin
      beat_valid_o = ej_valid_i && last_part;
      beat_o.data  = beat_data;
      beat_o.strb  = beat_bad ? '0 : (partial_q ? strb_flat[beat_cnt_q*StrbW+:StrbW] : '1);
      // Last beat: an earlier error, this beat's poison, or flits left after it.
      beat_o.err   = err_q || beat_bad || !ej_flit_i.tail;
    end else if (state_q == StFill) begin
      beat_valid_o = 1'b1;
      beat_o.err   = 1'b1;
    end
  end

  assign beat_push = beat_valid_o && beat_ready_i;
  assign poison_o  = beat_push && beat_o.last && beat_o.err;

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
        if (beat_push && last_beat) state_d = ej_flit_i.tail ? StHead : StDrain;
        else if (take && ej_flit_i.tail) state_d = StFill;
      end
      StFill: begin
        if (beat_push && last_beat) state_d = StHead;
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
    if (match_o) begin
      beat_cnt_d = '0;
      part_d = '0;
      strb_idx_d = '0;
      part_poison_d = 1'b0;
      // A lost W packet, a poisoned head, a head that is also the tail, or a beat count that
      // disagrees with the AW: the burst is answered SLVERR.
      err_d = hd_fill || ej_flit_i.poison || ej_flit_i.tail || (head.beats_m1 != query_len_i);
    end else if (state_q == StStrb && take) begin
      strb_idx_d = strb_idx_q + 1'b1;
      err_d      = err_q || ej_flit_i.poison || ej_flit_i.tail;
    end else if (state_q == StData && take) begin
      part_d        = last_part ? '0 : part_q + 1'b1;
      part_poison_d = !last_part && (part_poison_q || ej_flit_i.poison);
      err_d         = err_q || ej_flit_i.poison || (ej_flit_i.tail && !(last_part && last_beat));
      if (last_part) beat_cnt_d = beat_cnt_q + 1'b1;
    end else if (state_q == StFill && beat_push) begin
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
      wait_cnt_q    <= '0;
      expired_q     <= 1'b0;
    end else begin
      state_q       <= state_d;
      beat_cnt_q    <= beat_cnt_d;
      part_q        <= part_d;
      strb_idx_q    <= strb_idx_d;
      err_q         <= err_d;
      part_poison_q <= part_poison_d;
      wait_cnt_q    <= wait_cnt_d;
      expired_q     <= expired_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Burst fields (datapath, loaded when an AW is paired or filled)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : burst_reg
    if (match_o) begin
      len_q       <= query_len_i;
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
  `ORI_ASSERT(HeadOneCase, at_head |-> $onehot0({hd_pair, hd_fill, hd_mark, hd_lost_aw, hd_orphan}),
              clk_i, rst_ni)

endmodule
