// ori_ni_mi_rsp_merge: response path of the manager interface. Holds the VC0 unpacker
// (ori_ni_mi_rsp_unpack) and joins its B, parked-B and R streams with the local responder's,
// looks up the AXI ID of each response's tag and writes it into the B buffer
// (Cfg.mi_outstanding entries) or the R buffer (Cfg.mi_rbuf_beats beats) toward the AXI port
// (ori_ni_mi_rsp_queue: round-robin arbiter and buffer, one per channel). Every AW reserved a B
// entry and every AR its beats before it issued, so neither buffer is ever full for a response
// of a reserving transaction, and the unpacker drains VC0 at line rate.
// B: round-robin per response; a B whose write was marked with a WLAST mismatch answers SLVERR;
// the entry carries its slot's time stamp for the performance outputs.
// R: a network R run (pad beats and packet) keeps the channel to its final beat; local beats
// are arbitrated one by one (a local read of up to 256 beats takes R-buffer space beat by beat
// and must not hold the channel while it waits). Beats of different AXI IDs may interleave
// (AXI4 allows read data interleaving across IDs); beats of one ID never do.
// Completion: the named slot completes when its B or RLAST beat enters its buffer.
// Handshakes: valid/ready on every port; the buffers' ready is their registered not-full flag,
// so no AXI ready reaches the network side in the same cycle. Latency: one cycle (empty
// buffer; R buffer in RAM: see ori_ni_mi_rbuf).
`include "ori_assert.svh"

module ori_ni_mi_rsp_merge #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    parameter  bit            Axi5      = 1'b0,                           // AXI5 RPOISON, RDATACHK
    parameter  int unsigned   StampW    = ori_pkg::LatW + 4,
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   NumSlots  = Cfg.mi_outstanding,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(NumSlots),
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   IdW       = Cfg.axi_id_w,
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
    input  logic     [NumSlots-1:0]             slot_head_i,
    input  logic     [NumSlots-1:0]             slot_net_i,
    input  logic     [NumSlots-1:0]             slot_dir_i,
    input  logic     [NumSlots-1:0][  TagW-1:0] slot_tag_i,
    input  logic     [NumSlots-1:0][  LenW-1:0] slot_len_i,
    input  logic     [NumSlots-1:0]             slot_wdone_i,
    input  logic     [NumSlots-1:0]             slot_answered_i,
    input  logic     [NumSlots-1:0][EpochW-1:0] slot_epoch_i,
    input  logic     [NumSlots-1:0][  BeatsW:0] slot_pos_i,
    // Answers: holds by tag; loss requests, busy tags and delivered network R beats
    input  logic     [ NumTags-1:0]             hold_i,
    output logic     [ NumTags-1:0]             lost_req_o,
    output logic     [ NumTags-1:0]             tag_busy_o,
    output logic                                r_beat_o,
    output logic     [   SlotW-1:0]             r_beat_slot_o,
    // Local B
    input  logic                                lb_valid_i,
    output logic                                lb_ready_o,
    input  logic     [   SlotW-1:0]             lb_slot_i,
    input  logic     [    TagW-1:0]             lb_tag_i,
    input  logic     [   RespW-1:0]             lb_resp_i,
    // Local R
    input  logic                                lr_valid_i,
    output logic                                lr_ready_o,
    input  logic     [   SlotW-1:0]             lr_slot_i,
    input  logic     [    TagW-1:0]             lr_tag_i,
    input  logic     [   RespW-1:0]             lr_resp_i,
    input  logic                                lr_last_i,
    // Tag table and completion by slot
    input  logic     [ NumTags-1:0][   IdW-1:0] tag_id_i,
    output logic                                cpl_b_o,
    output logic     [   SlotW-1:0]             cpl_b_slot_o,
    input  logic                                cpl_b_werr_i,
    input  logic     [  StampW-1:0]             cpl_b_stamp_i,
    output logic                                cpl_r_o,
    output logic     [   SlotW-1:0]             cpl_r_slot_o,
    // AXI B and R (NoC clock side of the clock crossing)
    output logic                                b_valid_o,
    input  logic                                b_ready_i,
    output logic     [     IdW-1:0]             b_id_o,
    output logic     [   RespW-1:0]             b_resp_o,
    output logic     [   UserW-1:0]             b_user_o,
    output logic     [  StampW-1:0]             b_stamp_o,        // for the performance outputs
    output logic                                r_valid_o,
    input  logic                                r_ready_i,
    output logic     [     IdW-1:0]             r_id_o,
    output logic     [   DataW-1:0]             r_data_o,
    output logic     [   RespW-1:0]             r_resp_o,
    output logic                                r_poison_o,       // AXI5 RPOISON
    output logic     [ DataW/8-1:0]             r_datachk_o,      // AXI5 RDATACHK
    output logic                                r_last_o,
    output logic     [   UserW-1:0]             r_user_o,
    // Events and status
    output logic                                poison_o,
    output logic                                discard_o,
    output logic                                late_drop_o,
    output logic                                idle_o            // unpacker and buffers empty
);

  localparam int unsigned NumBSrc = 3;
  localparam int unsigned NumRSrc = 2;
  localparam int unsigned SrcNet = 0;
  localparam int unsigned SrcLocal = 1;
  localparam int unsigned SrcPark = 2;
  localparam int unsigned BDepth = NumSlots;
  localparam int unsigned RDepth = Cfg.mi_rbuf_beats;

  `ORI_ASSERT_INIT(RDepthHoldsBurst, RDepth >= ori_pkg::MaxBurstBeats)

  typedef struct packed {
    logic [IdW-1:0]    id;
    logic [RespW-1:0]  resp;
    logic [UserW-1:0]  user;
    logic [StampW-1:0] stamp;
  } b_out_t;

  // With Axi5 an R beat also holds {poison, datachk} (x5); without, one bit that is never read,
  // so its storage has no load.
  localparam int unsigned X5W = Axi5 ? 1 + DataW / 8 : 1;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [DataW-1:0] data;
    logic [RespW-1:0] resp;
    logic             last;
    logic [UserW-1:0] user;
    logic [X5W-1:0]   x5;
  } r_out_t;

  // ------------------------------------------------------------------------------------------
  // VC0 unpacker
  // ------------------------------------------------------------------------------------------
  logic             nb_valid;
  logic             nb_ready;
  logic [SlotW-1:0] nb_slot;
  logic [ TagW-1:0] nb_tag;
  logic [RespW-1:0] nb_resp;
  logic [UserW-1:0] nb_user;
  logic             pb_valid;
  logic             pb_ready;
  logic [SlotW-1:0] pb_slot;
  logic [ TagW-1:0] pb_tag;
  logic [RespW-1:0] pb_resp;
  logic [UserW-1:0] pb_user;
  logic             nr_valid;
  logic             nr_ready;
  logic [SlotW-1:0] nr_slot;
  logic [ TagW-1:0] nr_tag;
  logic [DataW-1:0] nr_data;
  logic [RespW-1:0] nr_resp;
  logic             nr_poison;
  logic             nr_last;
  logic             nr_end;
  logic [UserW-1:0] nr_user;
  logic             unpack_idle;

  ori_ni_mi_rsp_unpack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .Axi5     (Axi5)
  ) u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ej_valid_i     (ej_valid_i),
      .ej_ready_o     (ej_ready_o),
      .ej_flit_i      (ej_flit_i),
      .slot_valid_i   (slot_valid_i),
      .slot_head_i    (slot_head_i),
      .slot_net_i     (slot_net_i),
      .slot_dir_i     (slot_dir_i),
      .slot_tag_i     (slot_tag_i),
      .slot_len_i     (slot_len_i),
      .slot_wdone_i   (slot_wdone_i),
      .slot_answered_i(slot_answered_i),
      .slot_epoch_i   (slot_epoch_i),
      .slot_pos_i     (slot_pos_i),
      .hold_i         (hold_i),
      .lost_req_o     (lost_req_o),
      .tag_busy_o     (tag_busy_o),
      .b_valid_o      (nb_valid),
      .b_ready_i      (nb_ready),
      .b_slot_o       (nb_slot),
      .b_tag_o        (nb_tag),
      .b_resp_o       (nb_resp),
      .b_user_o       (nb_user),
      .pb_valid_o     (pb_valid),
      .pb_ready_i     (pb_ready),
      .pb_slot_o      (pb_slot),
      .pb_tag_o       (pb_tag),
      .pb_resp_o      (pb_resp),
      .pb_user_o      (pb_user),
      .r_valid_o      (nr_valid),
      .r_ready_i      (nr_ready),
      .r_slot_o       (nr_slot),
      .r_tag_o        (nr_tag),
      .r_data_o       (nr_data),
      .r_resp_o       (nr_resp),
      .r_poison_o     (nr_poison),
      .r_last_o       (nr_last),
      .r_end_o        (nr_end),
      .r_user_o       (nr_user),
      .poison_o       (poison_o),
      .discard_o      (discard_o),
      .late_drop_o    (late_drop_o),
      .idle_o         (unpack_idle)
  );

  // Network R beats entering the buffer, counted per slot by the timeout unit.
  assign r_beat_o      = nr_valid && nr_ready;
  assign r_beat_slot_o = nr_slot;

  // ------------------------------------------------------------------------------------------
  // B: arbitrated per response
  // ------------------------------------------------------------------------------------------
  logic   [NumBSrc-1:0] b_ready;
  logic   [        1:0] b_gnt_idx;
  logic                 b_push;
  logic   [  SlotW-1:0] b_sel_slot;
  logic   [   TagW-1:0] b_sel_tag;
  logic   [  RespW-1:0] b_sel_resp;
  logic   [  UserW-1:0] b_sel_user;
  logic                 b_empty;
  logic                 b_full;
  b_out_t               b_wr;
  b_out_t               b_rd;

  ori_ni_mi_rsp_queue #(
      .data_t(b_out_t),
      .Lock  (1'b0),
      .NumSrc(NumBSrc),
      .Depth (BDepth)
  ) u_b_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  ({pb_valid, lb_valid_i, nb_valid}),
      .ready_o  (b_ready),
      .end_i    ('1),
      .gnt_idx_o(b_gnt_idx),
      .push_o   (b_push),
      .wr_data_i(b_wr),
      .valid_o  (b_valid_o),
      .ready_i  (b_ready_i),
      .data_o   (b_rd),
      .empty_o  (b_empty),
      .full_o   (b_full)
  );

  assign nb_ready   = b_ready[SrcNet];
  assign lb_ready_o = b_ready[SrcLocal];
  assign pb_ready   = b_ready[SrcPark];

  always_comb begin : b_select
    unique case (b_gnt_idx)
      2'(SrcLocal): begin
        b_sel_slot = lb_slot_i;
        b_sel_tag  = lb_tag_i;
        b_sel_resp = lb_resp_i;
        b_sel_user = '0;
      end
      2'(SrcPark): begin
        b_sel_slot = pb_slot;
        b_sel_tag  = pb_tag;
        b_sel_resp = pb_resp;
        b_sel_user = pb_user;
      end
      default: begin
        b_sel_slot = nb_slot;
        b_sel_tag  = nb_tag;
        b_sel_resp = nb_resp;
        b_sel_user = nb_user;
      end
    endcase
  end

  assign cpl_b_o      = b_push;
  assign cpl_b_slot_o = b_sel_slot;

  always_comb begin : b_build
    b_wr.id    = tag_id_i[b_sel_tag];
    b_wr.resp  = cpl_b_werr_i ? ori_pkg::AxiRespSlverr : b_sel_resp;
    b_wr.user  = b_sel_user;
    b_wr.stamp = cpl_b_stamp_i;
  end

  assign b_id_o    = b_rd.id;
  assign b_resp_o  = b_rd.resp;
  assign b_user_o  = b_rd.user;
  assign b_stamp_o = b_rd.stamp;

  // ------------------------------------------------------------------------------------------
  // R: the network source locked from the first to the final beat of a run
  // ------------------------------------------------------------------------------------------
  logic   [NumRSrc-1:0] r_ready;
  logic                 r_gnt_idx;
  logic                 r_push;
  logic   [  SlotW-1:0] r_sel_slot;
  logic   [   TagW-1:0] r_sel_tag;
  logic                 r_empty;
  logic                 r_full;
  r_out_t               r_wr;
  r_out_t               r_rd;

  ori_ni_mi_rsp_queue #(
      .data_t(r_out_t),
      .Lock  (1'b1),
      .NumSrc(NumRSrc),
      .Depth (RDepth)
  ) u_r_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  ({lr_valid_i, nr_valid}),
      .ready_o  (r_ready),
      .end_i    ({1'b1, nr_end}),
      .gnt_idx_o(r_gnt_idx),
      .push_o   (r_push),
      .wr_data_i(r_wr),
      .valid_o  (r_valid_o),
      .ready_i  (r_ready_i),
      .data_o   (r_rd),
      .empty_o  (r_empty),
      .full_o   (r_full)
  );

  assign nr_ready   = r_ready[SrcNet];
  assign lr_ready_o = r_ready[SrcLocal];
  assign r_sel_slot = r_gnt_idx ? lr_slot_i : nr_slot;
  assign r_sel_tag  = r_gnt_idx ? lr_tag_i : nr_tag;

  // AXI5 RDATACHK of every beat entering the R buffer (the payload after the ejection port's
  // SECDED check, or the zero data of a local beat), stored with it.
  logic [DataW/8-1:0] r_wr_chk;

  if (Axi5) begin : g_r_chk
    ori_byte_parity_gen #(
        .Width(DataW)
    ) u_r_chk (
        .data_i(r_gnt_idx ? '0 : nr_data),
        .chk_o (r_wr_chk)
    );
  end else begin : g_no_r_chk
    assign r_wr_chk = '0;

    logic unused_nr_poison;
    assign unused_nr_poison = nr_poison;
  end

  always_comb begin : r_build
    r_wr.id   = tag_id_i[r_sel_tag];
    r_wr.data = r_gnt_idx ? '0 : nr_data;
    r_wr.resp = r_gnt_idx ? lr_resp_i : nr_resp;
    r_wr.last = r_gnt_idx ? lr_last_i : nr_last;
    r_wr.user = r_gnt_idx ? '0 : nr_user;
    r_wr.x5   = '0;
    if (Axi5) r_wr.x5 = X5W'({!r_gnt_idx && nr_poison, r_wr_chk});
  end

  assign cpl_r_o      = r_push && r_wr.last;
  assign cpl_r_slot_o = r_sel_slot;

  assign r_id_o       = r_rd.id;
  assign r_data_o     = r_rd.data;
  assign r_resp_o     = r_rd.resp;
  assign r_last_o     = r_rd.last;
  assign r_user_o     = r_rd.user;

  if (Axi5) begin : g_r_x5
    assign r_poison_o  = r_rd.x5[X5W-1];
    assign r_datachk_o = r_rd.x5[X5W-2:0];
  end else begin : g_no_r_x5
    assign r_poison_o  = 1'b0;
    assign r_datachk_o = '0;

    logic unused_r_x5;
    assign unused_r_x5 = r_rd.x5;
  end

  assign idle_o = unpack_idle && b_empty && r_empty;

  // ------------------------------------------------------------------------------------------
  // Assertions: the reservation keeps both buffers from filling up under a waiting response.
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(RLastEndsRun, (r_push && r_wr.last && !r_gnt_idx) |-> nr_end, clk_i, rst_ni)
  `ORI_ASSERT(RBufNeverFull, (nr_valid || lr_valid_i) |-> !r_full, clk_i, rst_ni)
  `ORI_ASSERT(BBufNeverFull, (nb_valid || lb_valid_i || pb_valid) |-> !b_full, clk_i, rst_ni)

endmodule
