// ori_ni_mi_rsp_unpack: response unpacker of the manager interface, on the VC0 ejection
// channel of the flit port (AXI network interface specification, "Response identification").
// A head names its slot; it is live when clean and its slot is outstanding toward the network
// in its direction with its tag and epoch and not answered here. A live head of the oldest slot
// of its tag (no answer of that tag pending) is taken: a B {type 0, tag, slot, epoch, resp,
// user} goes to the B merge, or into the park register while its write still lacks W done; an
// R {type 1, tag, slot, epoch, resp, beats_m1, last, first, user} gives R beats from position
// first (SLVERR pad beats from the slot's delivered count up to it), RLAST at position len; a
// first below the delivered count or above len drains it (discard_o). A truncated packet, or
// one with last that ends before RLAST, is completed with SLVERR beats (to RLAST with last,
// else to its announced count); beats after RLAST are drained. A live head of a younger slot
// waits and raises lost_req_o for its tag. Other heads are drained: late_drop_o (a B or an R
// packet with last) when the slot is free, answered, reused or of another epoch; discard_o.
// With Axi5 a poisoned beat keeps the packet's resp and sets r_poison_o instead of SLVERR.
// Handshakes: ej_valid_i/ej_ready_o, one flit per cycle; b, pb (parked B) and r valid/ready
// toward the merge, whose ready is never low while a reservation is held. Latency:
// combinational from the ejection channel to the B and R outputs (the merge registers them).
`include "ori_assert.svh"

module ori_ni_mi_rsp_unpack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    parameter  bit            Axi5      = 1'b0,                           // AXI5 RPOISON
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   NumSlots  = Cfg.mi_outstanding,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(NumSlots),
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   DataW     = Cfg.axi_data_w,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   RespW     = ori_pkg::AxiRespW
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // VC0 ejection channel of the flit port
    input  logic                                ej_valid_i,
    output logic                                ej_ready_o,
    input  ni_flit_t                            ej_flit_i,
    // Outstanding table, by slot
    input  logic     [NumSlots-1:0]             slot_valid_i,
    input  logic     [NumSlots-1:0]             slot_head_i,      // oldest of its tag
    input  logic     [NumSlots-1:0]             slot_net_i,
    input  logic     [NumSlots-1:0]             slot_dir_i,       // 0 write, 1 read
    input  logic     [NumSlots-1:0][  TagW-1:0] slot_tag_i,
    input  logic     [NumSlots-1:0][  LenW-1:0] slot_len_i,
    input  logic     [NumSlots-1:0]             slot_wdone_i,
    input  logic     [NumSlots-1:0]             slot_answered_i,
    input  logic     [NumSlots-1:0][EpochW-1:0] slot_epoch_i,
    input  logic     [NumSlots-1:0][  BeatsW:0] slot_pos_i,       // R beats delivered
    // Answers: holds by tag, loss requests and busy tags toward the timeout unit
    input  logic     [ NumTags-1:0]             hold_i,
    output logic     [ NumTags-1:0]             lost_req_o,
    output logic     [ NumTags-1:0]             tag_busy_o,
    // B toward the response merge
    output logic                                b_valid_o,
    input  logic                                b_ready_i,
    output logic     [   SlotW-1:0]             b_slot_o,
    output logic     [    TagW-1:0]             b_tag_o,
    output logic     [   RespW-1:0]             b_resp_o,
    output logic     [   UserW-1:0]             b_user_o,
    // Parked B (its write's W done came after the B) toward the response merge
    output logic                                pb_valid_o,
    input  logic                                pb_ready_i,
    output logic     [   SlotW-1:0]             pb_slot_o,
    output logic     [    TagW-1:0]             pb_tag_o,
    output logic     [   RespW-1:0]             pb_resp_o,
    output logic     [   UserW-1:0]             pb_user_o,
    // R beats toward the response merge
    output logic                                r_valid_o,
    input  logic                                r_ready_i,
    output logic     [   SlotW-1:0]             r_slot_o,
    output logic     [    TagW-1:0]             r_tag_o,
    output logic     [   DataW-1:0]             r_data_o,
    output logic     [   RespW-1:0]             r_resp_o,
    output logic                                r_poison_o,       // AXI5 RPOISON of the beat
    output logic                                r_last_o,         // RLAST
    output logic                                r_end_o,          // final beat of this run
    output logic     [   UserW-1:0]             r_user_o,
    // Events and status
    output logic                                poison_o,
    output logic                                discard_o,
    output logic                                late_drop_o,
    output logic                                idle_o            // no packet, no parked B
);

  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned NumParts = DataW / FlitW;
  localparam int unsigned PartW = ori_pkg::clog2_min1(NumParts);
  localparam int unsigned PktSlotW = ori_pkg::SlotW;
  localparam int unsigned PosW = BeatsW + 1;
  // Response head fields, least significant first (AXI network interface specification).
  localparam int unsigned TypeBit = 0;
  localparam int unsigned TagLsb = 1;
  localparam int unsigned SlotLsb = TagLsb + TagW;
  localparam int unsigned EpochLsb = SlotLsb + PktSlotW;
  localparam int unsigned RespLsb = EpochLsb + EpochW;
  localparam int unsigned BUserLsb = RespLsb + RespW;
  localparam int unsigned BeatsLsb = RespLsb + RespW;
  localparam int unsigned LastBit = BeatsLsb + BeatsW;
  localparam int unsigned FirstLsb = LastBit + 1;
  localparam int unsigned RUserLsb = FirstLsb + BeatsW;
  localparam logic TypeB = 1'b0;

  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(RHeadFitsFlit, RUserLsb + UserW <= FlitW)
  `ORI_ASSERT_INIT(DataIsFlitMultiple, (NumParts >= 1) && (NumParts * FlitW == DataW))
  `ORI_ASSERT_INIT(SlotsFitField, (NumSlots >= 1) && (NumSlots <= (1 << PktSlotW)))

  typedef enum logic [2:0] {
    StHead,    // expect a head flit
    StPre,     // SLVERR beats up to the packet's first position (earlier packets lost)
    StBeats,   // beat flits of an R packet
    StPad,     // SLVERR beats completing a truncated or early-ending R packet
    StDiscard  // drain to the tail
  } state_e;

  state_e                state_q;
  state_e                state_d;
  logic   [   SlotW-1:0] slot_q;
  logic   [    TagW-1:0] tag_q;
  logic   [   RespW-1:0] resp_q;
  logic   [  BeatsW-1:0] beats_m1_q;
  logic                  last_q;
  logic   [   UserW-1:0] user_q;
  logic   [  BeatsW-1:0] len_q;
  logic   [  BeatsW-1:0] first_q;  // position of the packet's first beat
  logic                  trunc_q;  // the head was the tail: pad beats only
  logic   [    PosW-1:0] pos_q;  // position of the next beat in the burst
  logic   [    PosW-1:0] pos_d;
  logic   [  BeatsW-1:0] cnt_q;  // index of the next beat in the packet
  logic   [  BeatsW-1:0] cnt_d;
  logic   [   PartW-1:0] part_q;
  logic   [   PartW-1:0] part_d;
  logic                  part_err_q;  // a poisoned part in the beat being assembled
  logic                  part_err_d;
  logic                  pkt_err_q;  // a poisoned, missing or padded beat in this packet
  logic                  pkt_err_d;

  // ------------------------------------------------------------------------------------------
  // Head evaluation: the slot field indexes the outstanding table (no search).
  // ------------------------------------------------------------------------------------------
  logic   [   FlitW-1:0] pl;
  logic   [    TagW-1:0] hd_tag;
  logic   [PktSlotW-1:0] hd_slot_field;
  logic   [   SlotW-1:0] hd_slot;
  logic   [  EpochW-1:0] hd_epoch;
  logic   [  BeatsW-1:0] hd_beats_m1;
  logic                  hd_last;
  logic   [  BeatsW-1:0] hd_first;
  logic                  hd_is_b;
  logic                  hd_clean;
  logic                  hd_in_range;
  logic                  hd_live;
  logic                  hd_take;
  logic                  hd_wait;
  logic                  hd_late;
  logic   [  BeatsW-1:0] hd_len;
  logic   [    PosW-1:0] hd_pos;
  logic                  hd_pad;  // pad beats up to the packet's first position
  logic                  hd_stale;  // first already answered, or beyond the burst
  logic                  hd_capture;
  logic                  hd_park;

  assign pl            = ej_flit_i.payload;
  assign hd_tag        = pl[TagLsb+:TagW];
  assign hd_slot_field = pl[SlotLsb+:PktSlotW];
  assign hd_slot       = SlotW'(hd_slot_field);
  assign hd_epoch      = pl[EpochLsb+:EpochW];
  assign hd_beats_m1   = pl[BeatsLsb+:BeatsW];
  assign hd_last       = pl[LastBit];
  assign hd_first      = pl[FirstLsb+:BeatsW];
  assign hd_is_b       = (pl[TypeBit] == TypeB);
  assign hd_clean      = ej_valid_i && ej_flit_i.head && !ej_flit_i.poison;
  assign hd_in_range   = (32'(hd_slot_field) < NumSlots);
  assign hd_len        = slot_len_i[hd_slot][BeatsW-1:0];
  assign hd_pos        = slot_pos_i[hd_slot];
  assign hd_pad        = (PosW'(hd_first) > hd_pos);
  assign hd_stale      = (PosW'(hd_first) < hd_pos) || (hd_first > hd_len);

  // A B is a single flit; the slot must be live in the head's direction.
  always_comb begin : head_match
    hd_live = hd_clean && hd_in_range && slot_valid_i[hd_slot] && slot_net_i[hd_slot] &&
        (slot_dir_i[hd_slot] == !hd_is_b) && (slot_tag_i[hd_slot] == hd_tag) &&
        (slot_epoch_i[hd_slot] == hd_epoch) && !slot_answered_i[hd_slot] &&
        (!hd_is_b || ej_flit_i.tail);
    hd_take = hd_live && slot_head_i[hd_slot] && !hold_i[hd_tag];
    hd_wait = hd_live && !hd_take;
    // Late: the named slot is free, answered here, or reused with another epoch.
    hd_late = hd_clean && hd_in_range && !hd_live &&
        (!slot_valid_i[hd_slot] || slot_answered_i[hd_slot] ||
         (slot_epoch_i[hd_slot] != hd_epoch));
  end

  // Registered, to keep the slot lookup out of the answer select. A request of cycle t is
  // used in t+1; the waiting head is still at the front then (it is not taken while an older
  // slot of its tag waits). While the tag is held (an answer pending) no request is
  // registered, so a request from before the answer's completion never reaches the slot that
  // has become the oldest by it.
  logic [NumTags-1:0] lost_req_q;
  logic [NumTags-1:0] lost_req_d;

  always_comb begin : loss_request
    for (int unsigned t = 0; t < NumTags; t++) begin
      lost_req_d[t] = (state_q == StHead) && hd_wait && !slot_head_i[hd_slot] &&
          (hd_tag == TagW'(t)) && !hold_i[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : loss_request_reg
    if (!rst_ni) begin
      lost_req_q <= '0;
    end else begin
      lost_req_q <= lost_req_d;
    end
  end

  assign lost_req_o = lost_req_q;

  // ------------------------------------------------------------------------------------------
  // Park register: a B whose write has not yet taken its last W beat (WLAST came late)
  // ------------------------------------------------------------------------------------------
  logic             park_valid_q;
  logic [SlotW-1:0] park_slot_q;
  logic [ TagW-1:0] park_tag_q;
  logic [RespW-1:0] park_resp_q;
  logic [UserW-1:0] park_user_q;
  logic             park_load;

  assign hd_park   = hd_take && hd_is_b && !slot_wdone_i[hd_slot];
  assign park_load = (state_q == StHead) && hd_park && !park_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : park_valid_reg
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
    end else if (park_load) begin
      park_valid_q <= 1'b1;
    end else if (pb_valid_o && pb_ready_i) begin
      park_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : park_data_reg
    if (park_load) begin
      park_slot_q <= hd_slot;
      park_tag_q  <= hd_tag;
      park_resp_q <= pl[RespLsb+:RespW];
      park_user_q <= pl[BUserLsb+:UserW];
    end
  end

  assign pb_valid_o = park_valid_q && slot_wdone_i[park_slot_q];
  assign pb_slot_o  = park_slot_q;
  assign pb_tag_o   = park_tag_q;
  assign pb_resp_o  = park_resp_q;
  assign pb_user_o  = park_user_q;

  // ------------------------------------------------------------------------------------------
  // Beat data: the low parts are held until the last part of the beat arrives.
  // ------------------------------------------------------------------------------------------
  logic             ej_go;
  logic             beat_end;
  logic             beat_out;
  logic             beat_err;
  logic             beat_poison;
  logic             pkt_final;
  logic             part_store;
  logic             rlast;
  logic [DataW-1:0] beat_data;

  assign ej_go       = ej_valid_i && ej_ready_o;
  assign beat_end    = (part_q == PartW'(NumParts - 1));
  assign beat_out    = beat_end || ej_flit_i.tail;
  assign beat_poison = ej_flit_i.poison || part_err_q;
  assign beat_err    = beat_poison || !beat_end;
  assign pkt_final   = (cnt_q == beats_m1_q);
  assign rlast       = (pos_q == PosW'(len_q));

  if (NumParts == 1) begin : g_one_part
    assign beat_data = pl;

    // One flit per beat: no part is held.
    logic unused_part_store;
    assign unused_part_store = part_store;
  end else begin : g_parts
    logic [NumParts-2:0][FlitW-1:0] parts_q;

    always_ff @(posedge clk_i) begin : part_reg
      if (part_store) parts_q[part_q] <= pl;
    end

    assign beat_data = {pl, parts_q};
  end

  // ------------------------------------------------------------------------------------------
  // Outputs and flow control
  // ------------------------------------------------------------------------------------------
  assign b_slot_o = hd_slot;
  assign b_tag_o  = hd_tag;
  assign b_resp_o = pl[RespLsb+:RespW];
  assign b_user_o = pl[BUserLsb+:UserW];
  assign r_slot_o = slot_q;
  assign r_tag_o  = tag_q;
  assign r_user_o = user_q;
  assign r_last_o = rlast;

  always_comb begin : flow
    b_valid_o  = 1'b0;
    r_valid_o  = 1'b0;
    ej_ready_o = 1'b0;
    r_data_o   = beat_data;
    r_resp_o   = resp_q;
    r_poison_o = 1'b0;
    r_end_o    = rlast;
    hd_capture = 1'b0;
    part_store = 1'b0;
    unique case (state_q)
      StHead: begin
        if (hd_wait) begin
          ej_ready_o = 1'b0;
        end else if (hd_take && hd_is_b) begin
          b_valid_o  = !hd_park;
          ej_ready_o = hd_park ? !park_valid_q : b_ready_i;
        end else begin
          ej_ready_o = 1'b1;
          hd_capture = hd_take;
        end
      end
      StPre: begin
        r_valid_o = 1'b1;
        r_data_o  = '0;
        r_resp_o  = ori_pkg::AxiRespSlverr;
      end
      StBeats: begin
        r_valid_o  = ej_valid_i && beat_out;
        ej_ready_o = beat_out ? r_ready_i : 1'b1;
        part_store = ej_valid_i && !beat_out;
        r_end_o    = rlast || (pkt_final && !last_q);
        // A truncated beat is SLVERR; a poisoned one SLVERR, or with Axi5 RPOISON and the resp
        // as received.
        if (!beat_end || (beat_poison && !Axi5)) r_resp_o = ori_pkg::AxiRespSlverr;
        r_poison_o = Axi5 && beat_end && beat_poison;
      end
      StPad: begin
        r_valid_o = 1'b1;
        r_data_o  = '0;
        r_resp_o  = ori_pkg::AxiRespSlverr;
        r_end_o   = rlast || (!last_q && pkt_final);
      end
      default: ej_ready_o = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Packet sequencing
  // ------------------------------------------------------------------------------------------
  logic r_go;

  assign r_go = r_valid_o && r_ready_i;

  always_comb begin : sequence_next
    state_d     = state_q;
    pos_d       = pos_q;
    cnt_d       = cnt_q;
    part_d      = part_q;
    part_err_d  = part_err_q;
    pkt_err_d   = pkt_err_q;
    poison_o    = 1'b0;
    discard_o   = 1'b0;
    late_drop_o = 1'b0;
    unique case (state_q)
      StHead: begin
        pos_d      = hd_pos;
        cnt_d      = '0;
        part_d     = '0;
        part_err_d = 1'b0;
        pkt_err_d  = 1'b0;
        if (ej_go && !hd_take) begin
          // Not attributable to a live transaction: drained to its tail.
          late_drop_o = hd_late && (hd_is_b || hd_last);
          discard_o   = !hd_late;
          if (!ej_flit_i.tail) state_d = StDiscard;
        end else if (hd_capture) begin
          if (hd_stale) begin
            // Its positions are answered already, or lie beyond the burst: drained.
            discard_o = 1'b1;
            if (!ej_flit_i.tail) state_d = StDiscard;
          end else if (hd_pad) begin
            pkt_err_d = 1'b1;
            state_d   = StPre;
          end else if (ej_flit_i.tail) begin
            pkt_err_d = 1'b1;
            state_d   = StPad;
          end else begin
            state_d = StBeats;
          end
        end
      end
      StPre: begin
        if (r_go) begin
          pos_d = pos_q + PosW'(1);
          if (pos_q + PosW'(1) == PosW'(first_q)) state_d = trunc_q ? StPad : StBeats;
        end
      end
      StBeats: begin
        if (ej_go) begin
          if (!beat_out) begin
            part_d     = part_q + PartW'(1);
            part_err_d = part_err_q || ej_flit_i.poison;
          end else begin
            part_d     = '0;
            part_err_d = 1'b0;
            pos_d      = pos_q + PosW'(1);
            cnt_d      = cnt_q + BeatsW'(1);
            pkt_err_d  = pkt_err_q || beat_err;
            if (pkt_final && last_q && !rlast) begin
              // The burst ended early at the subordinate: SLVERR beats up to RLAST; flits
              // after the announced beats are drained as headless flits afterwards.
              pkt_err_d = 1'b1;
              state_d   = StPad;
            end else if (rlast || pkt_final) begin
              // End of the burst or of this packet: anything after it is drained.
              poison_o  = pkt_err_q || beat_err;
              discard_o = !ej_flit_i.tail;
              state_d   = ej_flit_i.tail ? StHead : StDiscard;
            end else if (ej_flit_i.tail) begin
              pkt_err_d = 1'b1;
              state_d   = StPad;
            end
          end
        end
      end
      StPad: begin
        if (r_go) begin
          pos_d = pos_q + PosW'(1);
          cnt_d = cnt_q + BeatsW'(1);
          if (r_end_o) begin
            poison_o = 1'b1;
            state_d  = StHead;
          end
        end
      end
      default: begin
        if (ej_go && ej_flit_i.tail) state_d = StHead;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sequence_regs
    if (!rst_ni) begin
      state_q    <= StHead;
      pos_q      <= '0;
      cnt_q      <= '0;
      part_q     <= '0;
      part_err_q <= 1'b0;
      pkt_err_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      pos_q      <= pos_d;
      cnt_q      <= cnt_d;
      part_q     <= part_d;
      part_err_q <= part_err_d;
      pkt_err_q  <= pkt_err_d;
    end
  end

  always_ff @(posedge clk_i) begin : head_regs
    if (hd_capture) begin
      slot_q     <= hd_slot;
      tag_q      <= hd_tag;
      resp_q     <= pl[RespLsb+:RespW];
      beats_m1_q <= hd_beats_m1;
      last_q     <= hd_last;
      user_q     <= pl[RUserLsb+:UserW];
      len_q      <= hd_len;
      first_q    <= hd_first;
      trunc_q    <= ej_flit_i.tail;
    end
  end

  // A head at the front (taken or waiting), a packet whose beats are being delivered, a B
  // parked: no answer of that tag may start.
  always_comb begin : busy_tags
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_busy_o[t] = (state_q inside {StPre, StBeats, StPad}) && (tag_q == TagW'(t));
      if ((state_q == StHead) && ej_valid_i && ej_flit_i.head && (hd_tag == TagW'(t))) begin
        tag_busy_o[t] = 1'b1;
      end
      if (park_valid_q && (park_tag_q == TagW'(t))) tag_busy_o[t] = 1'b1;
    end
  end

  assign idle_o = (state_q == StHead) && !park_valid_q;

  // The source node is not needed: slot and epoch name the transaction.
  logic unused_src;
  assign unused_src = ^ej_flit_i.node;

  `ORI_ASSERT(BHeld, (b_valid_o && !b_ready_i) |=> b_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(RHeld, (r_valid_o && !r_ready_i) |=> r_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(OneResponseKind, !(b_valid_o && r_valid_o), clk_i, rst_ni)
  `ORI_ASSERT(NoBWhenHeld, b_valid_o |-> !hold_i[hd_tag], clk_i, rst_ni)
  // Only the write in the W packer's drop state can lack W done when its B comes.
  `ORI_ASSERT(ParkFreeWhenNeeded, ((state_q == StHead) && hd_park) |-> !park_valid_q, clk_i, rst_ni)
  `ORI_ASSERT(PreBeforeFirst, (state_q == StPre) |-> (pos_q < PosW'(first_q)), clk_i, rst_ni)
  `ORI_ASSERT(PosWithinBurst, (state_q inside {StPre, StBeats, StPad}) |-> (pos_q <= PosW'(len_q)),
              clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(LostReqOneHot, lost_req_d, clk_i, rst_ni)

endmodule
