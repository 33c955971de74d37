// ori_ni_mi_rsp_unpack: response unpacker of the manager interface, on the VC0 ejection
// channel of the flit port. A B flit {type 0, tag, resp, user} becomes one B; an R packet
// {type 1, tag, resp, beats_m1, last, user} and its beats (DataW / FlitW flits each, low part
// first) become beats_m1 + 1 R beats with last_o (RLAST) on the final beat of a packet whose
// last is set, and end_o on the final beat of every packet.
// Errors: a poisoned beat flit makes its beat SLVERR; a packet closed by its tail before its
// beats are complete (a truncated packet) is completed with SLVERR beats, RLAST in place; each
// such packet pulses poison_o once. A packet whose head is poisoned (a B included), or whose
// tag is not active in the packet's direction toward the network, cannot be attributed: it is
// drained to its tail and pulses discard_o. Flits after the announced beats are drained too.
// Timeout: a clean head of a tag with a drop mark is a late response: its packet is drained,
// and a B or an R packet with last uses the mark (drop_use_o, late_drop_o). A head of a tag
// on hold (its timed-out transaction's local answer is pending) waits at the channel front.
// tag_busy_o names the tag of a head at the front and of a packet in progress.
// Handshakes: ej_valid_i/ej_ready_o, one flit per cycle; ej_ready_o follows the B or R ready
// of the response merge for a flit that completes a response. Latency: combinational from the
// ejection channel to the B and R outputs (the merge registers them).
`include "ori_assert.svh"

module ori_ni_mi_rsp_unpack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   DataW     = Cfg.axi_data_w,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   RespW     = ori_pkg::AxiRespW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // VC0 ejection channel of the flit port
    input  logic                   ej_valid_i,
    output logic                   ej_ready_o,
    input  ni_flit_t               ej_flit_i,
    // Tag state
    input  logic     [NumTags-1:0] tag_active_i,
    input  logic     [NumTags-1:0] tag_dir_i,       // 0 write, 1 read
    input  logic     [NumTags-1:0] tag_local_i,
    // Timeout: drop marks and holds by tag, busy tags
    input  logic     [NumTags-1:0] drop_mark_i,
    input  logic     [NumTags-1:0] hold_i,
    output logic                   drop_use_o,
    output logic     [   TagW-1:0] drop_use_tag_o,
    output logic     [NumTags-1:0] tag_busy_o,
    // B toward the response merge
    output logic                   b_valid_o,
    input  logic                   b_ready_i,
    output logic     [   TagW-1:0] b_tag_o,
    output logic     [  RespW-1:0] b_resp_o,
    output logic     [  UserW-1:0] b_user_o,
    // R beats toward the response merge
    output logic                   r_valid_o,
    input  logic                   r_ready_i,
    output logic     [   TagW-1:0] r_tag_o,
    output logic     [  DataW-1:0] r_data_o,
    output logic     [  RespW-1:0] r_resp_o,
    output logic                   r_last_o,        // RLAST
    output logic                   r_end_o,         // final beat of this packet
    output logic     [  UserW-1:0] r_user_o,
    // Events
    output logic                   poison_o,
    output logic                   discard_o,
    output logic                   late_drop_o
);

  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned NumParts = DataW / FlitW;
  localparam int unsigned PartW = ori_pkg::clog2_min1(NumParts);
  // Response head fields, least significant first (AXI network interface specification).
  localparam int unsigned TypeBit = 0;
  localparam int unsigned TagLsb = 1;
  localparam int unsigned RespLsb = TagLsb + TagW;
  localparam int unsigned BUserLsb = RespLsb + RespW;
  localparam int unsigned BeatsLsb = RespLsb + RespW;
  localparam int unsigned LastBit = BeatsLsb + BeatsW;
  localparam int unsigned RUserLsb = LastBit + 1;
  localparam logic TypeB = 1'b0;
  localparam logic DirWrite = 1'b0;
  localparam logic DirRead = 1'b1;

  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(RHeadFitsFlit, RUserLsb + UserW <= FlitW)
  `ORI_ASSERT_INIT(DataIsFlitMultiple, (NumParts >= 1) && (NumParts * FlitW == DataW))

  typedef enum logic [1:0] {
    StHead,    // expect a head flit
    StBeats,   // beat flits of an R packet
    StPad,     // SLVERR beats completing a truncated R packet
    StDiscard  // drain to the tail
  } state_e;

  state_e              state_q;
  state_e              state_d;
  logic   [  TagW-1:0] tag_q;
  logic   [ RespW-1:0] resp_q;
  logic   [BeatsW-1:0] beats_m1_q;
  logic                last_q;
  logic   [ UserW-1:0] user_q;
  logic   [BeatsW-1:0] beat_q;
  logic   [BeatsW-1:0] beat_d;
  logic   [ PartW-1:0] part_q;
  logic   [ PartW-1:0] part_d;
  logic                part_err_q;  // a poisoned part in the beat being assembled
  logic                part_err_d;
  logic                pkt_err_q;  // a poisoned or missing beat earlier in this packet
  logic                pkt_err_d;

  logic                ej_go;
  logic   [ FlitW-1:0] pl;
  logic   [  TagW-1:0] hd_tag;
  logic                hd_is_b;
  logic                b_ok;
  logic                r_ok;
  logic                hd_late;
  logic                hd_wait;
  logic                hd_capture;
  logic                beat_end;
  logic                beat_out;
  logic                beat_err;
  logic                pkt_final;
  logic                part_store;

  assign pl = ej_flit_i.payload;
  assign hd_tag = pl[TagLsb+:TagW];
  assign hd_is_b = (pl[TypeBit] == TypeB);
  assign ej_go = ej_valid_i && ej_ready_o;
  assign beat_end = (part_q == PartW'(NumParts - 1));
  assign beat_out = beat_end || ej_flit_i.tail;
  assign beat_err = ej_flit_i.poison || part_err_q || !beat_end;
  assign pkt_final = (beat_q == beats_m1_q);

  // A B is a single clean flit (head and tail); an R head must be clean too. A clean head of
  // a tag with a drop mark is late; one of a tag on hold waits.
  assign hd_late = ej_flit_i.head && !ej_flit_i.poison && drop_mark_i[hd_tag];
  assign hd_wait = ej_flit_i.head && !ej_flit_i.poison && !drop_mark_i[hd_tag] && hold_i[hd_tag];
  assign b_ok = ej_flit_i.head && ej_flit_i.tail && !ej_flit_i.poison && tag_active_i[hd_tag] &&
      (tag_dir_i[hd_tag] == DirWrite) && !tag_local_i[hd_tag];
  assign r_ok = ej_flit_i.head && !ej_flit_i.poison && tag_active_i[hd_tag] &&
      (tag_dir_i[hd_tag] == DirRead) && !tag_local_i[hd_tag];

  // ------------------------------------------------------------------------------------------
  // Beat data: the low parts are held until the last part of the beat arrives.
  // ------------------------------------------------------------------------------------------
  logic [DataW-1:0] beat_data;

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
  assign b_tag_o  = hd_tag;
  assign b_resp_o = pl[RespLsb+:RespW];
  assign b_user_o = pl[BUserLsb+:UserW];
  assign r_tag_o  = tag_q;
  assign r_user_o = user_q;
  assign r_last_o = last_q && pkt_final;
  assign r_end_o  = pkt_final;

  always_comb begin : flow
    b_valid_o  = 1'b0;
    r_valid_o  = 1'b0;
    ej_ready_o = 1'b0;
    r_data_o   = beat_data;
    r_resp_o   = resp_q;
    hd_capture = 1'b0;
    part_store = 1'b0;
    unique case (state_q)
      StHead: begin
        if (hd_late) begin
          ej_ready_o = 1'b1;
        end else if (hd_wait) begin
          ej_ready_o = 1'b0;
        end else if (hd_is_b && b_ok) begin
          b_valid_o  = ej_valid_i;
          ej_ready_o = b_ready_i;
        end else begin
          ej_ready_o = 1'b1;
          hd_capture = ej_valid_i && r_ok && !hd_is_b;
        end
      end
      StBeats: begin
        r_valid_o  = ej_valid_i && beat_out;
        ej_ready_o = beat_out ? r_ready_i : 1'b1;
        part_store = ej_valid_i && !beat_out;
        if (beat_err) r_resp_o = ori_pkg::AxiRespSlverr;
      end
      StPad: begin
        r_valid_o = 1'b1;
        r_data_o  = '0;
        r_resp_o  = ori_pkg::AxiRespSlverr;
      end
      default: ej_ready_o = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Packet sequencing
  // ------------------------------------------------------------------------------------------
  always_comb begin : sequence_next
    state_d    = state_q;
    beat_d     = beat_q;
    part_d     = part_q;
    part_err_d = part_err_q;
    pkt_err_d  = pkt_err_q;
    poison_o   = 1'b0;
    discard_o  = 1'b0;
    drop_use_o = 1'b0;
    unique case (state_q)
      StHead: begin
        beat_d     = '0;
        part_d     = '0;
        part_err_d = 1'b0;
        pkt_err_d  = 1'b0;
        if (ej_go) begin
          if (hd_late) begin
            drop_use_o = hd_is_b || pl[LastBit];
            if (!ej_flit_i.tail) state_d = StDiscard;
          end else if (hd_capture) begin
            if (ej_flit_i.tail) begin
              pkt_err_d = 1'b1;
              state_d   = StPad;
            end else begin
              state_d = StBeats;
            end
          end else if (!(hd_is_b && b_ok)) begin
            // A clean B is one flit and needs no sequencing; anything else is discarded.
            discard_o = 1'b1;
            if (!ej_flit_i.tail) state_d = StDiscard;
          end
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
            beat_d     = beat_q + BeatsW'(1);
            pkt_err_d  = pkt_err_q || beat_err;
            if (pkt_final) begin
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
        if (r_ready_i) begin
          beat_d = beat_q + BeatsW'(1);
          if (pkt_final) begin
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
      beat_q     <= '0;
      part_q     <= '0;
      part_err_q <= 1'b0;
      pkt_err_q  <= 1'b0;
    end else begin
      state_q    <= state_d;
      beat_q     <= beat_d;
      part_q     <= part_d;
      part_err_q <= part_err_d;
      pkt_err_q  <= pkt_err_d;
    end
  end

  always_ff @(posedge clk_i) begin : head_regs
    if (hd_capture) begin
      tag_q      <= hd_tag;
      resp_q     <= pl[RespLsb+:RespW];
      beats_m1_q <= pl[BeatsLsb+:BeatsW];
      last_q     <= pl[LastBit];
      user_q     <= pl[RUserLsb+:UserW];
    end
  end

  assign drop_use_tag_o = hd_tag;
  assign late_drop_o    = drop_use_o;

  // A head at the front (taken or waiting) and a packet whose beats are being delivered.
  always_comb begin : busy_tags
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_busy_o[t] = ((state_q == StBeats) || (state_q == StPad)) && (tag_q == TagW'(t));
      if ((state_q == StHead) && ej_valid_i && ej_flit_i.head && (hd_tag == TagW'(t))) begin
        tag_busy_o[t] = 1'b1;
      end
    end
  end

  // The source node is not needed: the tag names the transaction.
  logic unused_src;
  assign unused_src = ^ej_flit_i.node;

  `ORI_ASSERT(BHeld, (b_valid_o && !b_ready_i) |=> b_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(RHeld, (r_valid_o && !r_ready_i) |=> r_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(OneResponseKind, !(b_valid_o && r_valid_o), clk_i, rst_ni)
  `ORI_ASSERT(NoBWhenHeld, b_valid_o |-> !hold_i[hd_tag], clk_i, rst_ni)

endmodule
