// ori_ni_si: subordinate interface, an AXI4 (Lite = 0) or AXI4-Lite (Lite = 1) manager port
// facing a subordinate, joined to the network by the NI flit port (inj_* / ej_*).
// Requests (VC2): ARs go to the read issue queue, AWs to the pending-write store (one FIFO per
// source). W packets (VC1) are matched to the oldest pending AW of their source by write
// sequence number; the AW is then issued with ID = {source, tag} and the beats follow. B and R
// (VC0) go back to the source named by the ID's upper bits, R packets store-and-forward.
// Latency (zero load, NoC cycles): request flit taken from ej_* in t -> AR on axi_req_o in
// t+1; W head taken in t -> AW in t+1, first W beat in t+2 (one flit per beat); B taken on
// axi_rsp_i in t -> B flit on inj_* in t+1; last R beat taken in t -> R head on inj_* in t+1.
// Lite adds one cycle on AW and AR. Handshakes: AXI valid/ready; valid/ready per class on the
// flit port. Events: evt_o, one-cycle pulses, registered.
`include "ori_assert.svh"

module ori_ni_si #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   NodeId     = 8,
    parameter  bit            Lite       = 1'b0,
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    parameter  type           ni_flit_t  = logic,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses,
    localparam int unsigned   TimeoutW   = ori_pkg::TimeoutW
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // AXI4 manager port (NoC clock side of the clock crossing)
    output axi_req_t                          axi_req_o,
    input  axi_rsp_t                          axi_rsp_i,
    // NI flit port
    output logic             [NumClasses-1:0] inj_valid_o,
    input  logic             [NumClasses-1:0] inj_ready_i,
    output ni_flit_t         [NumClasses-1:0] inj_flit_o,
    input  logic             [NumClasses-1:0] ej_valid_i,
    output logic             [NumClasses-1:0] ej_ready_o,
    input  ni_flit_t         [NumClasses-1:0] ej_flit_i,
    // Timeout timebase (ori_cfg), for a W packet whose AW never comes
    input  logic                              timeout_tick_i,
    input  logic             [  TimeoutW-1:0] timeout_limit_i,
    // Events
    output ori_pkg::ni_evt_t                  evt_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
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
  localparam int unsigned WseqW = ori_pkg::WseqW;
  // W queue: a whole burst and two beats, so that a W head is taken when the burst fits and
  // bursts still stream without a bubble behind a zero-wait subordinate.
  localparam int unsigned WQDepth = ori_pkg::MaxBurstBeats + 2;
  localparam int unsigned WFreeW = $clog2(WQDepth + 1);
  localparam int unsigned EvtPendW = 4;
  localparam logic [EvtPendW-1:0] EvtPendMax = '1;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(NodeIdIsSi, (NodeId < ori_pkg::num_routers(Cfg)) && ori_pkg::is_si(
                   Cfg.ep[NodeId]))
  `ORI_ASSERT_INIT(LiteMatchesEp, Lite == (Cfg.ep[NodeId] == ori_pkg::EpSiAxiLite))
  `ORI_ASSERT_INIT(IdFitsSourceTag, NodeW + TagW <= IdW)
  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(HasManagers, ori_pkg::num_mi(Cfg) >= 1)

  // ------------------------------------------------------------------------------------------
  // Internal types. req_t is the request packet layout (AXI network interface specification,
  // "Packet layouts"), least significant field last in the declaration: the whole AR, and the
  // AW without its write sequence number, which follows addr in an AW packet.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [UserW-1:0] user;
    logic [3:0]       qos;
    logic [2:0]       prot;
    logic [3:0]       cache;
    logic             lock;
    logic [1:0]       burst;
    logic [2:0]       size;
    logic [7:0]       len;
    logic [TagW-1:0]  tag;
    logic             is_ar;  // packet type: 0 AW, 1 AR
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
    logic [NodeW-1:0] src;
    logic [TagW-1:0]  tag;
    logic [RespW-1:0] resp;
    logic [UserW-1:0] user;
  } b_rsp_t;

  typedef struct packed {
    logic [NodeW-1:0]  src;
    logic [TagW-1:0]   tag;
    logic [RespW-1:0]  resp;
    logic [BeatsW-1:0] beats_m1;
    logic              last;
    logic [UserW-1:0]  user;
  } r_desc_t;

  // ------------------------------------------------------------------------------------------
  // Signals between the units
  // ------------------------------------------------------------------------------------------
  axi_req_t                        core_req;  // AXI4 side of the core (before the Lite conversion)
  axi_rsp_t                        core_rsp;
  axi_req_t                        issue_req;
  logic                            ar_valid;
  logic                            ar_ready;
  src_req_t                        ar_req;
  logic                            aw_push;
  src_req_t                        aw_push_req;
  logic             [   WseqW-1:0] aw_push_wseq;
  logic                            aw_push_discard;
  logic                            aw_push_drop;
  logic                            req_discard;
  logic             [   NodeW-1:0] query_src;
  logic                            query_src_mi;
  logic                            query_avail;
  logic             [  BeatsW-1:0] query_len;
  logic             [   WseqW-1:0] query_wseq;
  logic                            query_discard;
  logic             [  WFreeW-1:0] w_free;
  logic                            w_discard;
  logic                            rsp_discard;
  logic                            store_pop;
  logic                            aw_pop_valid;
  src_req_t                        aw_pop_req;
  logic                            wr_match;
  logic                            slot_avail;
  logic                            wr_done;
  logic                            beat_valid;
  logic                            beat_ready;
  w_beat_t                         beat;
  logic                            w_poison;
  logic                            w_last;
  logic                            w_err;
  logic                            b_ready;
  logic                            b_valid;
  logic                            b_pack_ready;
  b_rsp_t                          b_rsp;
  logic                            r_ready;
  logic                            r_last;
  logic                            desc_valid;
  logic                            desc_ready;
  r_desc_t                         desc;
  logic             [   DataW-1:0] rbeat_data;
  logic                            rbeat_pop;
  ori_pkg::ni_evt_t                evt_d;
  ori_pkg::ni_evt_t                evt_q;
  logic             [         1:0] discard_src;  // discards this cycle (VC0, VC1, VC2)
  logic             [  EvtPendW:0] discard_sum;
  logic             [EvtPendW-1:0] discard_pend_d;
  logic             [EvtPendW-1:0] discard_pend_q;

  // ------------------------------------------------------------------------------------------
  // Requests (VC2) and the pending-write store
  // ------------------------------------------------------------------------------------------
  ori_ni_si_req_unpack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .req_t    (req_t),
      .src_req_t(src_req_t)
  ) u_req_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ej_valid_i  (ej_valid_i[ReqVc]),
      .ej_ready_o  (ej_ready_o[ReqVc]),
      .ej_flit_i   (ej_flit_i[ReqVc]),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready),
      .ar_o        (ar_req),
      .aw_valid_o  (aw_push),
      .aw_o        (aw_push_req),
      .aw_wseq_o   (aw_push_wseq),
      .aw_discard_o(aw_push_discard),
      .discard_o   (req_discard)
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
      .push_wseq_i    (aw_push_wseq),
      .push_discard_i (aw_push_discard),
      .push_drop_o    (aw_push_drop),
      .query_src_i    (query_src),
      .query_src_mi_o (query_src_mi),
      .query_avail_o  (query_avail),
      .query_len_o    (query_len),
      .query_wseq_o   (query_wseq),
      .query_discard_o(query_discard),
      .pop_i          (store_pop),
      .aw_valid_o     (aw_pop_valid),
      .aw_o           (aw_pop_req)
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
      .query_src_mi_i (query_src_mi),
      .query_avail_i  (query_avail),
      .query_len_i    (query_len),
      .query_wseq_i   (query_wseq),
      .query_discard_i(query_discard),
      .pop_o          (store_pop),
      .match_o        (wr_match),
      .slot_avail_i   (slot_avail),
      .w_free_i       (w_free),
      .timeout_tick_i (timeout_tick_i),
      .timeout_limit_i(timeout_limit_i),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .poison_o       (w_poison),
      .discard_o      (w_discard)
  );

  // ------------------------------------------------------------------------------------------
  // Issue of AW, W and AR, write tracking, R buffer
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
      .ar_valid_i  (ar_valid),
      .ar_ready_o  (ar_ready),
      .ar_i        (ar_req),
      .aw_valid_i  (aw_pop_valid),
      .aw_i        (aw_pop_req),
      .wr_match_i  (wr_match),
      .slot_avail_o(slot_avail),
      .wr_done_i   (wr_done),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .w_free_o    (w_free),
      .w_last_o    (w_last),
      .w_err_o     (w_err),
      .r_last_i    (r_last),
      .axi_req_o   (issue_req),
      .axi_rsp_i   (core_rsp)
  );

  ori_ni_si_btrack #(
      .Cfg      (Cfg),
      .axi_rsp_t(axi_rsp_t),
      .src_req_t(src_req_t),
      .b_rsp_t  (b_rsp_t)
  ) u_btrack (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .alloc_i   (aw_pop_valid),
      .alloc_aw_i(aw_pop_req),
      .w_last_i  (w_last),
      .w_err_i   (w_err),
      .axi_rsp_i (core_rsp),
      .b_ready_o (b_ready),
      .b_valid_o (b_valid),
      .b_ready_i (b_pack_ready),
      .b_o       (b_rsp),
      .wr_done_o (wr_done)
  );

  ori_ni_si_rbuf #(
      .Cfg      (Cfg),
      .axi_rsp_t(axi_rsp_t),
      .r_desc_t (r_desc_t)
  ) u_rbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .axi_rsp_i   (core_rsp),
      .r_ready_o   (r_ready),
      .r_last_o    (r_last),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc),
      .beat_data_o (rbeat_data),
      .beat_pop_i  (rbeat_pop)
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
      .beat_data_i (rbeat_data),
      .beat_pop_o  (rbeat_pop),
      .inj_valid_o (inj_valid_o[RspVc]),
      .inj_ready_i (inj_ready_i[RspVc]),
      .inj_flit_o  (inj_flit_o[RspVc])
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
        .core_req_i(core_req),
        .core_rsp_o(core_rsp),
        .axi_req_o (axi_req_o),
        .axi_rsp_i (axi_rsp_i)
    );
  end else begin : g_axi4
    assign axi_req_o = core_req;
    assign core_rsp  = axi_rsp_i;
  end

  // ------------------------------------------------------------------------------------------
  // Events, registered. poison_rsp has one source (the W unpacker). discard has three, one
  // per VC (an AW that is both poisoned and from a non-MI source is one VC2 discard): the
  // ones beyond the pulse of this cycle wait in a pending count, pulsed in the following
  // cycles; the count saturates at EvtPendMax, so only a sustained flood past one discard per
  // cycle can lose a count.
  // ------------------------------------------------------------------------------------------
  always_comb begin : discard_count
    discard_src    = 2'(req_discard || aw_push_drop) + 2'(w_discard) + 2'(rsp_discard);
    discard_sum    = (EvtPendW + 1)'(discard_pend_q) + (EvtPendW + 1)'(discard_src);
    discard_pend_d = discard_pend_q;
    if (discard_sum > (EvtPendW + 1)'(EvtPendMax)) begin
      discard_pend_d = EvtPendMax;
    end else if (discard_sum != '0) begin
      discard_pend_d = EvtPendW'(discard_sum - 1'b1);
    end
  end

  always_comb begin : evt_build
    evt_d            = '0;
    evt_d.poison_rsp = w_poison;
    evt_d.discard    = (discard_sum != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : evt_reg
    if (!rst_ni) begin
      evt_q          <= '0;
      discard_pend_q <= '0;
    end else begin
      evt_q          <= evt_d;
      discard_pend_q <= discard_pend_d;
    end
  end

  assign evt_o = evt_q;

  `ORI_ASSERT_KNOWN(EjReadyKnown, ej_ready_o, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(InjValidKnown, inj_valid_o, clk_i, rst_ni)

endmodule
