// ori_ni_mi_w_pack: W packer of the manager interface. Holds the W order queue (one entry per
// issued AW, in AW order: slot, epoch, tag, destination, len, local) and attributes the beats
// of the W buffer to those AWs in order.
// Network write: once the burst is complete in the W buffer (store-and-forward), sends on VC1
// the head flit {tag, slot, epoch, beats_m1, partial, user}, the strobe flits when partial, then
// len + 1 beats of DataW / FlitW flits each, one flit per cycle. Each beat is popped from the
// buffer with the flit before its first one and read then (the buffer's registered read), so
// the buffer has room for the next burst's last beat while this burst's last beat is sent. A
// burst whose WLAST comes early is completed with zero beats (strobes zero); the beats of a
// burst whose WLAST is missing at beat len + 1 are dropped up to WLAST. Either case marks the
// transaction's slot (its B becomes SLVERR) and pulses proto_err_o. wdone_o names the slot
// once its beats are all taken: with the tail flit, or when the dropped extra beats reach WLAST.
// Local write (DECERR or SLVERR): the beats are consumed up to WLAST and the local response
// {tag, resp} is pushed with the last of them, so the B follows the last W beat.
// Handshakes: ord_valid_i/ord_ready_o (registered not-full flag); inj_valid_o/inj_ready_i;
// lb_valid_o/lb_ready_i. Latency: the head flit is offered in the cycle the burst is complete
// and its AW entry is at the front; the next burst's head follows the tail in the next cycle.
`include "ori_assert.svh"

module ori_ni_mi_w_pack #(
    parameter ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg,
    parameter type ni_flit_t = logic,
    localparam int unsigned TagW = ori_pkg::TagW,
    localparam int unsigned BeatsW = ori_pkg::BeatsW,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = Cfg.axi_data_w / 8,
    localparam int unsigned UserW = Cfg.axi_user_w,
    localparam int unsigned FlitW = Cfg.flit_data_w,
    localparam int unsigned NodeW = ori_pkg::node_w(Cfg),
    localparam int unsigned LenW = ori_pkg::AxiLenW,
    localparam int unsigned RespW = ori_pkg::AxiRespW,
    localparam int unsigned EpochW = ori_pkg::EpochW,
    localparam int unsigned SlotW = ori_pkg::clog2_min1(Cfg.mi_outstanding),
    localparam int unsigned StrbIdxW = ori_pkg::clog2_min1(ori_pkg::MaxBurstBeats * StrbW / FlitW)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // W order queue, written at AW issue
    input  logic                    ord_valid_i,
    output logic                    ord_ready_o,
    input  logic     [   SlotW-1:0] ord_slot_i,
    input  logic     [    TagW-1:0] ord_tag_i,
    input  logic     [   NodeW-1:0] ord_dest_i,
    input  logic     [    LenW-1:0] ord_len_i,
    input  logic     [  EpochW-1:0] ord_epoch_i,      // epoch of the AW's slot
    input  logic                    ord_local_i,
    input  logic     [   RespW-1:0] ord_resp_i,       // response of a local write
    // W buffer
    input  logic                    wb_head_valid_i,
    input  logic     [   DataW-1:0] wb_pop_data_i,    // data of the beat popped last cycle
    input  logic                    wb_pop_poison_i,  // that beat travels poisoned (AXI5)
    input  logic     [   UserW-1:0] wb_head_user_i,
    input  logic                    wb_head_last_i,
    output logic                    wb_pop_o,
    output logic     [  BeatsW-1:0] wb_len_o,
    input  logic                    wb_complete_i,
    input  logic                    wb_partial_i,
    input  logic                    wb_mismatch_i,
    output logic     [StrbIdxW-1:0] wb_strb_idx_o,
    input  logic     [   FlitW-1:0] wb_strb_flit_i,
    // VC1 injection channel of the flit port
    output logic                    inj_valid_o,
    input  logic                    inj_ready_i,
    output ni_flit_t                inj_flit_o,
    // Local write response
    output logic                    lb_valid_o,
    input  logic                    lb_ready_i,
    output logic     [   SlotW-1:0] lb_slot_o,
    output logic     [    TagW-1:0] lb_tag_o,
    output logic     [   RespW-1:0] lb_resp_o,
    // Outstanding table: W error mark; W data of a network write all taken (W done)
    output logic                    werr_set_o,
    output logic     [   SlotW-1:0] werr_slot_o,
    output logic                    wdone_o,
    output logic     [   SlotW-1:0] wdone_slot_o,
    // Event and status
    output logic                    proto_err_o,
    output logic                    idle_o            // no AW waiting for its W data
);

  localparam int unsigned NumParts = DataW / FlitW;
  localparam int unsigned PartW = ori_pkg::clog2_min1(NumParts);
  localparam int unsigned OrdDepth = Cfg.mi_outstanding;
  localparam int unsigned BeatsPerStrbFlit = FlitW / StrbW;
  localparam int unsigned StrbShift = $clog2(BeatsPerStrbFlit);
  localparam int unsigned PktSlotW = ori_pkg::SlotW;
  localparam int unsigned HeadW = TagW + PktSlotW + EpochW + BeatsW + 1 + UserW;

  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(
      DataIsFlitMultiple,
      (NumParts >= 1) && (NumParts * FlitW == DataW) && ((NumParts & (NumParts - 1)) == 0))
  `ORI_ASSERT_INIT(HeadFitsFlit, HeadW <= FlitW)

  typedef struct packed {
    logic [SlotW-1:0]  slot;
    logic [TagW-1:0]   tag;
    logic [NodeW-1:0]  dest;
    logic [LenW-1:0]   len;
    logic [EpochW-1:0] epoch;
    logic              local_rsp;
    logic [RespW-1:0]  resp;
  } ord_t;

  typedef enum logic [2:0] {
    StIdle,  // wait for an AW entry and, for a network write, its complete burst
    StStrb,  // strobe flits
    StBeat,  // beat flits, stored or zero
    StDrop,  // beats after beat len + 1, up to WLAST
    StLocal  // beats of a local write, up to WLAST
  } state_e;

  ord_t                          ord_wr;
  ord_t                          ord;
  logic                          ord_valid;
  logic                          ord_pop;
  logic [$clog2(OrdDepth+1)-1:0] ord_level;

  assign ord_wr = '{
          slot: ord_slot_i,
          tag: ord_tag_i,
          dest: ord_dest_i,
          len: ord_len_i,
          epoch: ord_epoch_i,
          local_rsp: ord_local_i,
          resp: ord_resp_i
      };

  ori_fifo #(
      .Depth (OrdDepth),
      .data_t(ord_t)
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(ord_valid_i),
      .wr_ready_o(ord_ready_o),
      .wr_data_i (ord_wr),
      .rd_valid_o(ord_valid),
      .rd_ready_i(ord_pop),
      .rd_data_o (ord),
      .level_o   (ord_level)
  );

  logic unused_ord_level;
  assign unused_ord_level = ^ord_level;

  state_e                state_q;
  state_e                state_d;
  logic   [StrbIdxW-1:0] strb_idx_q;
  logic   [StrbIdxW-1:0] strb_idx_d;
  logic   [  BeatsW-1:0] beat_q;
  logic   [  BeatsW-1:0] beat_d;
  logic   [   PartW-1:0] part_q;
  logic   [   PartW-1:0] part_d;
  logic                  seg_done_q;  // WLAST of this burst already taken: send zero beats
  logic                  seg_done_d;
  logic   [    LenW-1:0] local_cnt_q;  // index of the next beat of a local write, saturating
  logic   [    LenW-1:0] local_cnt_d;
  logic                  beat_zero_q;  // the beat being sent is zero (after an early WLAST)

  logic                  flit_go;
  logic                  last_strb;
  logic                  beat_end;
  logic                  tail;
  logic                  head_go;
  logic                  fetch;  // this flit is the last before a beat: take that beat
  logic                  fetch_pop;

  assign wb_len_o      = ord.len[BeatsW-1:0];
  assign wb_strb_idx_o = strb_idx_q;
  assign flit_go       = inj_valid_o && inj_ready_i;
  assign head_go       = (state_q == StIdle) && flit_go;
  assign last_strb     = (strb_idx_q == StrbIdxW'(wb_len_o >> StrbShift));
  assign beat_end      = (part_q == PartW'(NumParts - 1));
  assign tail          = (beat_q == wb_len_o) && beat_end;

  // ------------------------------------------------------------------------------------------
  // Flit build
  // ------------------------------------------------------------------------------------------
  always_comb begin : flit_build
    inj_flit_o        = '0;
    inj_flit_o.node   = ord.dest;
    inj_flit_o.poison = 1'b0;
    inj_valid_o       = 1'b0;
    unique case (state_q)
      StIdle: begin
        inj_valid_o = ord_valid && !ord.local_rsp && wb_complete_i;
        inj_flit_o.head = 1'b1;
        inj_flit_o.payload = FlitW'({
          wb_head_user_i, wb_partial_i, wb_len_o, ord.epoch, PktSlotW'(ord.slot), ord.tag
        });
      end
      StStrb: begin
        inj_valid_o        = 1'b1;
        inj_flit_o.payload = wb_strb_flit_i;
      end
      StBeat: begin
        inj_valid_o        = 1'b1;
        inj_flit_o.tail    = tail;
        inj_flit_o.payload = beat_zero_q ? '0 : wb_pop_data_i[part_q*FlitW+:FlitW];
        // Every flit of a poisoned beat carries the poison (AXI5; 0 otherwise).
        inj_flit_o.poison  = !beat_zero_q && wb_pop_poison_i;
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Beat consumption and the local response
  // ------------------------------------------------------------------------------------------
  // The next beat is taken with the head flit (no strobe flits), the last strobe flit, or the
  // last flit of a beat before the tail; after the burst's WLAST the beat register loads zero.
  always_comb begin : beat_fetch
    unique case (state_q)
      StIdle:  fetch = head_go && !wb_partial_i;
      StStrb:  fetch = flit_go && last_strb;
      StBeat:  fetch = flit_go && beat_end && !tail;
      default: fetch = 1'b0;
    endcase
    // seg_done_q still describes the previous burst while in StIdle.
    fetch_pop = fetch && ((state_q == StIdle) || !seg_done_q);
  end

  // The fetched beat is read by the buffer at its pop; a beat after the burst's WLAST is zero.
  // Only pops in StDrop and StLocal read the buffer outside a fetch, and no beat flit follows
  // them before the next fetch.
  always_ff @(posedge clk_i) begin : beat_zero_reg
    if (fetch) beat_zero_q <= !fetch_pop;
  end

  always_comb begin : consume
    wb_pop_o   = 1'b0;
    lb_valid_o = 1'b0;
    unique case (state_q)
      StIdle:  wb_pop_o = fetch_pop;
      StStrb:  wb_pop_o = fetch_pop;
      StBeat:  wb_pop_o = fetch_pop;
      StDrop:  wb_pop_o = wb_head_valid_i;
      StLocal: begin
        lb_valid_o = wb_head_valid_i && wb_head_last_i;
        wb_pop_o   = wb_head_valid_i && (!wb_head_last_i || lb_ready_i);
      end
      default: ;
    endcase
  end

  assign lb_slot_o = ord.slot;
  assign lb_tag_o  = ord.tag;
  assign lb_resp_o = ord.resp;

  // ------------------------------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------------------------------
  always_comb begin : sequence_next
    state_d     = state_q;
    strb_idx_d  = strb_idx_q;
    beat_d      = beat_q;
    part_d      = part_q;
    seg_done_d  = seg_done_q;
    local_cnt_d = local_cnt_q;
    ord_pop     = 1'b0;
    unique case (state_q)
      StIdle: begin
        strb_idx_d  = '0;
        beat_d      = '0;
        part_d      = '0;
        seg_done_d  = 1'b0;
        local_cnt_d = '0;
        if (ord_valid && ord.local_rsp) begin
          state_d = StLocal;
        end else if (head_go) begin
          state_d = wb_partial_i ? StStrb : StBeat;
          if (fetch_pop && wb_head_last_i) seg_done_d = 1'b1;
        end
      end
      StStrb: begin
        if (flit_go) begin
          strb_idx_d = strb_idx_q + StrbIdxW'(1);
          if (last_strb) state_d = StBeat;
          if (fetch_pop && wb_head_last_i) seg_done_d = 1'b1;
        end
      end
      StBeat: begin
        if (flit_go) begin
          part_d = beat_end ? '0 : part_q + PartW'(1);
          if (fetch_pop && wb_head_last_i) seg_done_d = 1'b1;
          if (beat_end) beat_d = beat_q + BeatsW'(1);
          if (tail) begin
            if (seg_done_q) begin
              ord_pop = 1'b1;
              state_d = StIdle;
            end else begin
              state_d = StDrop;
            end
          end
        end
      end
      StDrop: begin
        if (wb_pop_o && wb_head_last_i) begin
          ord_pop = 1'b1;
          state_d = StIdle;
        end
      end
      StLocal: begin
        if (wb_pop_o) begin
          local_cnt_d = (local_cnt_q == '1) ? local_cnt_q : local_cnt_q + LenW'(1);
          if (wb_head_last_i) begin
            ord_pop = 1'b1;
            state_d = StIdle;
          end
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sequence_regs
    if (!rst_ni) begin
      state_q     <= StIdle;
      strb_idx_q  <= '0;
      beat_q      <= '0;
      part_q      <= '0;
      seg_done_q  <= 1'b0;
      local_cnt_q <= '0;
    end else begin
      state_q     <= state_d;
      strb_idx_q  <= strb_idx_d;
      beat_q      <= beat_d;
      part_q      <= part_d;
      seg_done_q  <= seg_done_d;
      local_cnt_q <= local_cnt_d;
    end
  end

  // WLAST mismatch: marked at the head flit of a network write, or at the WLAST of a local one
  // (whose response keeps its own code).
  assign werr_set_o = head_go && wb_mismatch_i;
  assign werr_slot_o = ord.slot;
  // The slot is still valid here: its B is parked until this point if it came earlier.
  assign wdone_o = ((state_q == StBeat) && flit_go && tail && seg_done_q) ||
      ((state_q == StDrop) && wb_pop_o && wb_head_last_i);
  assign wdone_slot_o = ord.slot;
  assign proto_err_o = werr_set_o ||
      ((state_q == StLocal) && wb_pop_o && wb_head_last_i && (local_cnt_q != ord.len));

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  assign idle_o = !ord_valid && (state_q == StIdle);

  `ORI_ASSERT(StoredBeatPresent, fetch_pop |-> wb_head_valid_i, clk_i, rst_ni)
  `ORI_ASSERT(NetworkBurstLegal,
              (ord_valid && !ord.local_rsp) |-> (ord.len < LenW'(ori_pkg::MaxBurstBeats)), clk_i,
              rst_ni)
  `ORI_ASSERT(InjHeld, (inj_valid_o && !inj_ready_i) |=> inj_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(LocalRspHeld, (lb_valid_o && !lb_ready_i) |=> lb_valid_o, clk_i, rst_ni)

endmodule
