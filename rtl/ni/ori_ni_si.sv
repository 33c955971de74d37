// ori_ni_si: subordinate interface, an AXI4 (Lite = 0) or AXI4-Lite (Lite = 1) manager port
// facing a subordinate, joined to the network by the NI flit port (inj_* / ej_*).
// Requests (VC2): ARs take a read entry, AWs go to the pending-write store (one entry per
// {source, slot}, per-source arrival order). W packets (VC1) are paired with their AW by {source,
// slot} and equal epochs, with loss rules for lost AWs and W packets; the AW is then issued
// with ID = {source, tag} and the beats follow. B and R (VC0) go back to the source named by
// the ID's upper bits with the {slot, epoch} of their request, R packets store-and-forward.
// A subordinate that holds a transaction for sub_timeout_limit_i ticks without progress in its
// direction is fenced: everything outstanding at it and every later request is answered
// SLVERR by the SI until fence_clear_i.
// Quiesce (quiesce_req_i / quiesce_ack_o, four-phase): later requests are answered SLVERR by
// the SI; the acknowledge rises when nothing is outstanding at the subordinate.
// Latency (zero load, NoC cycles): AR tail taken from ej_* in t -> AR on axi_req_o in t+1; W
// head paired in t -> AW in t+1, first W beat in t+2 (one flit per beat); B taken on axi_rsp_i
// in t -> B flit on inj_* in t+1; last R beat taken in t -> R head on inj_* in t+1. Lite adds
// one cycle on AW and AR. Handshakes: AXI valid/ready; valid/ready per class on the flit port.
// Events (evt_o) and status (stat_o): registered one-cycle pulses and levels.
`include "ori_assert.svh"

module ori_ni_si #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite       = 1'b0,
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    parameter  type           ni_flit_t  = logic,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses,
    localparam int unsigned   TimeoutW   = ori_pkg::TimeoutW
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // AXI4 manager port (NoC clock side of the clock crossing)
    output axi_req_t                           axi_req_o,
    input  axi_rsp_t                           axi_rsp_i,
    // NI flit port
    output logic              [NumClasses-1:0] inj_valid_o,
    input  logic              [NumClasses-1:0] inj_ready_i,
    output ni_flit_t          [NumClasses-1:0] inj_flit_o,
    input  logic              [NumClasses-1:0] ej_valid_i,
    output logic              [NumClasses-1:0] ej_ready_o,
    input  ni_flit_t          [NumClasses-1:0] ej_flit_i,
    // Timeout timebase (ori_cfg): one-cycle tick, SI limit in ticks (0: off)
    input  logic                               timeout_tick_i,
    input  logic              [  TimeoutW-1:0] sub_timeout_limit_i,
    // Quiesce, four-phase: level request (NoC clock), level acknowledge
    input  logic                               quiesce_req_i,
    output logic                               quiesce_ack_o,
    // Fence clear: one-cycle pulse from the node register
    input  logic                               fence_clear_i,
    // Status, events, clock-gate hint
    output ori_pkg::ni_stat_t                  stat_o,
    output ori_pkg::ni_evt_t                   evt_o,
    output logic                               idle_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned SlotW = ori_pkg::SlotW;
  localparam int unsigned EpochW = ori_pkg::EpochW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned RspVc = int'(ori_pkg::MsgRsp);
  localparam int unsigned WdataVc = int'(ori_pkg::MsgWdata);
  localparam int unsigned ReqVc = int'(ori_pkg::MsgReq);
  // W queue: a whole burst and two beats, so that a W head is taken when the burst fits and
  // bursts still stream without a bubble behind a zero-wait subordinate.
  localparam int unsigned WQDepth = ori_pkg::MaxBurstBeats + 2;
  localparam int unsigned WFreeW = $clog2(WQDepth + 1);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(IdFitsSourceTag, NodeW + TagW <= IdW)
  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(HasManagers, ori_pkg::num_mi(Cfg) >= 1)
  `ORI_ASSERT_INIT(SlotsFitField, Cfg.mi_outstanding <= (1 << SlotW))

  // ------------------------------------------------------------------------------------------
  // Internal types. req_t is the request packet layout (AXI network interface specification,
  // "Packet layouts"), least significant field last in the declaration; AW and AR alike.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AddrW-1:0]  addr;
    logic [UserW-1:0]  user;
    logic [3:0]        qos;
    logic [2:0]        prot;
    logic [3:0]        cache;
    logic              lock;
    logic [1:0]        burst;
    logic [2:0]        size;
    logic [7:0]        len;
    logic [EpochW-1:0] epoch;
    logic [SlotW-1:0]  slot;
    logic [TagW-1:0]   tag;
    logic              is_ar;  // packet type: 0 AW, 1 AR
  } req_t;

  typedef struct packed {
    logic [NodeW-1:0] src;
    req_t             req;
  } src_req_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
    logic [UserW-1:0] user;
    logic             err;   // on the last beat: the burst had a poisoned or missing part
  } w_beat_t;

  typedef struct packed {
    logic [NodeW-1:0]  src;
    logic [TagW-1:0]   tag;
    logic [SlotW-1:0]  slot;
    logic [EpochW-1:0] epoch;
    logic [RespW-1:0]  resp;
    logic [UserW-1:0]  user;
  } b_rsp_t;

  typedef struct packed {
    logic [NodeW-1:0]  src;
    logic [TagW-1:0]   tag;
    logic [SlotW-1:0]  slot;
    logic [EpochW-1:0] epoch;
    logic [RespW-1:0]  resp;
    logic              last;
    logic [BeatsW-1:0] idx;    // beat index in the burst
    logic [UserW-1:0]  user;
    logic [DataW-1:0]  data;
  } r_beat_t;

  typedef struct packed {
    logic [NodeW-1:0]  src;
    logic [TagW-1:0]   tag;
    logic [SlotW-1:0]  slot;
    logic [EpochW-1:0] epoch;
    logic [RespW-1:0]  resp;
    logic [BeatsW-1:0] beats_m1;
    logic              last;
    logic [BeatsW-1:0] first;     // burst beat index of the packet's first beat
    logic [UserW-1:0]  user;
  } r_desc_t;

  // ------------------------------------------------------------------------------------------
  // Signals between the units
  // ------------------------------------------------------------------------------------------
  axi_req_t              core_req;  // AXI4 side of the core (before the Lite conversion)
  axi_rsp_t              core_rsp;
  axi_req_t              issue_req;
  // Requests
  logic                  ar_valid;
  logic                  ar_ready;
  src_req_t              ar_req;
  logic                  arq_valid;
  logic                  arq_ready;
  src_req_t              arq_req;
  logic                  aw_push;
  src_req_t              aw_push_req;
  logic                  aw_push_marker;
  logic                  aw_push_drop;
  logic                  aw_retire;
  logic                  req_discard;
  logic                  req_busy;
  logic                  store_busy;
  // Store query and actions
  logic     [ NodeW-1:0] query_src;
  logic     [ SlotW-1:0] query_slot;
  logic                  query_busy;
  logic                  query_src_mi;
  logic                  query_slot_ok;
  logic                  s_valid;
  logic     [EpochW-1:0] s_epoch;
  logic     [BeatsW-1:0] s_len;
  logic                  h_valid;
  logic                  h_marker;
  logic                  h_current;
  logic                  h_stale;
  logic     [ SlotW-1:0] h_slot;
  logic     [BeatsW-1:0] h_len;
  logic                  consume;
  logic     [ SlotW-1:0] consume_slot;
  logic                  order_pop;
  logic                  w_retire;
  logic                  aw_pop_valid;
  src_req_t              aw_pop_req;
  logic                  aw_pop_own;
  // Writes
  logic                  wr_avail;
  logic                  aq_avail;
  logic                  aq_reserve;
  logic     [WFreeW-1:0] w_free;
  logic                  w_discard;
  logic                  w_busy;
  logic                  beat_valid;
  logic                  beat_ready;
  w_beat_t               beat;
  logic                  w_poison;
  logic                  w_last;
  logic                  w_err;
  logic                  queues_empty;
  // Responses
  logic                  b_ready;
  logic                  b_valid;
  logic                  b_pack_ready;
  b_rsp_t                b_rsp;
  logic                  r_ready;
  logic                  rbeat_valid;
  logic                  rbeat_ready;
  r_beat_t               rbeat;
  r_beat_t               rbuf_run;
  logic                  rbeat_same;
  logic                  desc_valid;
  logic                  desc_ready;
  r_desc_t               desc;
  logic     [ DataW-1:0] rbuf_data;
  logic                  rbuf_pop;
  logic                  rbuf_empty;
  logic                  pack_idle;
  logic                  rsp_discard;
  // Trackers and control
  logic                  blocked;
  logic                  fenced;
  logic                  wr_expire;
  logic                  rd_expire;
  logic                  wr_held;
  logic                  rd_held;
  logic                  wr_answer;
  logic                  rd_answer;
  logic                  wr_idle;
  logic                  rd_idle;
  logic                  ctrl_idle;
  logic                  lite_idle;
  logic                  wr_prog;
  logic                  rd_prog;

  // ------------------------------------------------------------------------------------------
  // Requests (VC2), read entries and the pending-write store
  // ------------------------------------------------------------------------------------------
  ori_ni_si_req_unpack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .req_t    (req_t),
      .src_req_t(src_req_t)
  ) u_req_unpack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ej_valid_i (ej_valid_i[ReqVc]),
      .ej_ready_o (ej_ready_o[ReqVc]),
      .ej_flit_i  (ej_flit_i[ReqVc]),
      .ar_valid_o (ar_valid),
      .ar_ready_i (ar_ready),
      .ar_o       (ar_req),
      .aw_valid_o (aw_push),
      .aw_o       (aw_push_req),
      .aw_marker_o(aw_push_marker),
      .discard_o  (req_discard),
      .busy_o     (req_busy)
  );

  ori_ni_si_wstore #(
      .Cfg      (Cfg),
      .req_t    (req_t),
      .src_req_t(src_req_t)
  ) u_wstore (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (aw_push),
      .push_data_i    (aw_push_req),
      .push_marker_i  (aw_push_marker),
      .push_drop_o    (aw_push_drop),
      .retire_o       (aw_retire),
      .query_src_i    (query_src),
      .query_slot_i   (query_slot),
      .query_busy_o   (query_busy),
      .query_src_mi_o (query_src_mi),
      .query_slot_ok_o(query_slot_ok),
      .s_valid_o      (s_valid),
      .s_epoch_o      (s_epoch),
      .s_len_o        (s_len),
      .h_valid_o      (h_valid),
      .h_marker_o     (h_marker),
      .h_current_o    (h_current),
      .h_stale_o      (h_stale),
      .h_slot_o       (h_slot),
      .h_len_o        (h_len),
      .consume_i      (consume),
      .consume_slot_i (consume_slot),
      .consume_own_i  (blocked),
      .pop_i          (order_pop),
      .retire_i       (w_retire),
      .aw_valid_o     (aw_pop_valid),
      .aw_o           (aw_pop_req),
      .aw_own_o       (aw_pop_own),
      .busy_o         (store_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Write data (VC1)
  // ------------------------------------------------------------------------------------------
  ori_ni_si_w_unpack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .w_beat_t (w_beat_t),
      .WQDepth  (WQDepth)
  ) u_w_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ej_valid_i     (ej_valid_i[WdataVc]),
      .ej_ready_o     (ej_ready_o[WdataVc]),
      .ej_flit_i      (ej_flit_i[WdataVc]),
      .query_src_o    (query_src),
      .query_slot_o   (query_slot),
      .query_busy_i   (query_busy),
      .query_src_mi_i (query_src_mi),
      .query_slot_ok_i(query_slot_ok),
      .s_valid_i      (s_valid),
      .s_epoch_i      (s_epoch),
      .s_len_i        (s_len),
      .h_valid_i      (h_valid),
      .h_marker_i     (h_marker),
      .h_current_i    (h_current),
      .h_stale_i      (h_stale),
      .h_slot_i       (h_slot),
      .h_len_i        (h_len),
      .consume_o      (consume),
      .consume_slot_o (consume_slot),
      .pop_o          (order_pop),
      .retire_o       (w_retire),
      .wr_avail_i     (wr_avail),
      .aq_avail_i     (aq_avail),
      .w_free_i       (w_free),
      .aq_reserve_o   (aq_reserve),
      .blocked_i      (blocked),
      .fenced_i       (fenced),
      .timeout_tick_i (timeout_tick_i),
      .timeout_limit_i(sub_timeout_limit_i),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .poison_o       (w_poison),
      .discard_o      (w_discard),
      .busy_o         (w_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Queues toward the subordinate, write and read entries, R buffer
  // ------------------------------------------------------------------------------------------
  ori_ni_si_issue #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .src_req_t(src_req_t),
      .w_beat_t (w_beat_t),
      .WQDepth  (WQDepth)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ar_valid_i  (arq_valid),
      .ar_ready_o  (arq_ready),
      .ar_i        (arq_req),
      .aw_valid_i  (aw_pop_valid),
      .aw_i        (aw_pop_req),
      .aq_reserve_i(aq_reserve),
      .aq_avail_o  (aq_avail),
      .flush_i     (fenced),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .w_free_o    (w_free),
      .w_last_o    (w_last),
      .w_err_o     (w_err),
      .empty_o     (queues_empty),
      .axi_req_o   (issue_req),
      .axi_rsp_i   (core_rsp)
  );

  ori_ni_si_btrack #(
      .Cfg      (Cfg),
      .axi_rsp_t(axi_rsp_t),
      .src_req_t(src_req_t),
      .b_rsp_t  (b_rsp_t)
  ) u_btrack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reserve_i  (consume),
      .avail_o    (wr_avail),
      .alloc_i    (aw_pop_valid),
      .alloc_aw_i (aw_pop_req),
      .alloc_own_i(aw_pop_own),
      .fenced_i   (fenced),
      .w_last_i   (w_last),
      .w_err_i    (w_err),
      .axi_rsp_i  (core_rsp),
      .b_ready_o  (b_ready),
      .b_valid_o  (b_valid),
      .b_ready_i  (b_pack_ready),
      .b_o        (b_rsp),
      .tick_i     (timeout_tick_i),
      .limit_i    (sub_timeout_limit_i),
      .prog_i     (wr_prog),
      .expire_o   (wr_expire),
      .held_o     (wr_held),
      .answer_o   (wr_answer),
      .idle_o     (wr_idle)
  );

  ori_ni_si_rtrack #(
      .Cfg      (Cfg),
      .axi_rsp_t(axi_rsp_t),
      .src_req_t(src_req_t),
      .r_beat_t (r_beat_t)
  ) u_rtrack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ar_valid_i  (ar_valid),
      .ar_ready_o  (ar_ready),
      .ar_i        (ar_req),
      .blocked_i   (blocked),
      .fenced_i    (fenced),
      .arq_valid_o (arq_valid),
      .arq_ready_i (arq_ready),
      .arq_o       (arq_req),
      .axi_rsp_i   (core_rsp),
      .r_ready_o   (r_ready),
      .beat_valid_o(rbeat_valid),
      .beat_ready_i(rbeat_ready),
      .beat_o      (rbeat),
      .run_i       (rbuf_run),
      .beat_same_o (rbeat_same),
      .tick_i      (timeout_tick_i),
      .limit_i     (sub_timeout_limit_i),
      .prog_i      (rd_prog),
      .expire_o    (rd_expire),
      .held_o      (rd_held),
      .answer_o    (rd_answer),
      .idle_o      (rd_idle)
  );

  ori_ni_si_rbuf #(
      .Cfg     (Cfg),
      .r_beat_t(r_beat_t),
      .r_desc_t(r_desc_t)
  ) u_rbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(rbeat_valid),
      .beat_ready_o(rbeat_ready),
      .beat_i      (rbeat),
      .run_o       (rbuf_run),
      .beat_same_i (rbeat_same),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc),
      .beat_data_o (rbuf_data),
      .beat_pop_i  (rbuf_pop),
      .empty_o     (rbuf_empty)
  );

  always_comb begin : core_req_build
    core_req         = issue_req;
    core_req.b_ready = b_ready;
    core_req.r_ready = r_ready;
  end

  // ------------------------------------------------------------------------------------------
  // Responses (VC0)
  // ------------------------------------------------------------------------------------------
  ori_ni_si_rsp_pack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .b_rsp_t  (b_rsp_t),
      .r_desc_t (r_desc_t)
  ) u_rsp_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .b_valid_i   (b_valid),
      .b_ready_o   (b_pack_ready),
      .b_i         (b_rsp),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i      (desc),
      .beat_data_i (rbuf_data),
      .beat_pop_o  (rbuf_pop),
      .inj_valid_o (inj_valid_o[RspVc]),
      .inj_ready_i (inj_ready_i[RspVc]),
      .inj_flit_o  (inj_flit_o[RspVc]),
      .idle_o      (pack_idle)
  );

  // The SI injects only responses and takes no responses. A VC0 flit cannot reach an SI in a
  // correct network (no node sends it one); it is taken and dropped so the VC never blocks,
  // and each stray head pulses discard.
  assign inj_valid_o[WdataVc] = 1'b0;
  assign inj_flit_o[WdataVc]  = '0;
  assign inj_valid_o[ReqVc]   = 1'b0;
  assign inj_flit_o[ReqVc]    = '0;
  assign ej_ready_o[RspVc]    = 1'b1;
  assign rsp_discard          = ej_valid_i[RspVc] && ej_flit_i[RspVc].head;

  logic unused_inj_ready;
  logic unused_ej_rsp;
  assign unused_inj_ready = inj_ready_i[WdataVc] ^ inj_ready_i[ReqVc];
  assign unused_ej_rsp    = ^{ej_flit_i[RspVc].tail, ej_flit_i[RspVc].poison,
                              ej_flit_i[RspVc].node, ej_flit_i[RspVc].payload};

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite conversion
  // ------------------------------------------------------------------------------------------
  if (Lite) begin : g_lite
    ori_ni_si_lite #(
        .Cfg      (Cfg),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_lite (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (fenced),
        .core_req_i(core_req),
        .core_rsp_o(core_rsp),
        .axi_req_o (axi_req_o),
        .axi_rsp_i (axi_rsp_i),
        .idle_o    (lite_idle)
    );
  end else begin : g_axi4
    assign axi_req_o = core_req;
    assign core_rsp  = axi_rsp_i;
    assign lite_idle = 1'b1;
  end

  // Progress of the subordinate at the port, per direction: pauses the response timers.
  assign wr_prog = (axi_req_o.aw_valid && axi_rsp_i.aw_ready) ||
      (axi_req_o.w_valid && axi_rsp_i.w_ready) || (axi_rsp_i.b_valid && axi_req_o.b_ready);
  assign rd_prog = (axi_req_o.ar_valid && axi_rsp_i.ar_ready) ||
      (axi_rsp_i.r_valid && axi_req_o.r_ready);

  // ------------------------------------------------------------------------------------------
  // Fence, quiesce, status and events
  // ------------------------------------------------------------------------------------------
  ori_ni_si_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quiesce_req_i (quiesce_req_i),
      .quiesce_ack_o (quiesce_ack_o),
      .fence_clear_i (fence_clear_i),
      .expire_i      (wr_expire || rd_expire),
      .held_i        (wr_held || rd_held),
      .queues_empty_i(queues_empty),
      .answer_i      ({rd_answer, wr_answer}),
      .discard_i     ({rsp_discard, w_discard, aw_retire, req_discard || aw_push_drop}),
      .poison_rsp_i  (w_poison),
      .blocked_o     (blocked),
      .fenced_o      (fenced),
      .stat_o        (stat_o),
      .evt_o         (evt_o),
      .idle_o        (ctrl_idle)
  );

  // Clock-gate hint: nothing held, buffered or in progress, no flit offered, no control change
  // due. AWs waiting in the store for their W packets change only when a flit arrives.
  assign idle_o = ctrl_idle && wr_idle && rd_idle && queues_empty && rbuf_empty && pack_idle &&
      lite_idle && !w_busy && !req_busy && !store_busy && (ej_valid_i == '0);

  `ORI_ASSERT_KNOWN(EjReadyKnown, ej_ready_o, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(InjValidKnown, inj_valid_o, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(IdleKnown, idle_o, clk_i, rst_ni)
  // The fence and the quiesce acknowledge never leave a transaction for the subordinate.
  `ORI_ASSERT(AckNothingHeld, quiesce_ack_o |-> !(wr_held || rd_held), clk_i, rst_ni)

endmodule
