// ori_ni_mi: manager interface, an AXI4 (Lite = 0) or AXI4-Lite (Lite = 1) subordinate port
// facing a manager, in the NoC clock behind its clock crossing (AXI network interface
// specification, "Manager interface (MI)").
// Request path, per direction: two-entry AXI queue (AxREADY is its registered not-full flag),
// decode stage (address regions and burst legality, registered), issue stage (tag lookup,
// outstanding limit, same-ID destination rule, response reservation; one request per cycle
// over both directions, round-robin), then the request packer on VC2 (slot and epoch in every
// request), or the local responder for DECERR and SLVERR.
// Write data: W buffer of two bursts, W packer on VC1 in AW order (store-and-forward).
// Responses: VC0 unpacker matching each response to its slot and epoch, merged with local
// responses into the B buffer and the R buffer, both reserved at issue, so VC0 drains at line
// rate. Timeout unit: an expired or lost network transaction is answered SLVERR by the local
// responder; late responses are dropped by slot and epoch.
// AXI5 poison and data check (Axi5, from Cfg.axi5 of this endpoint, AXI4 only): address check
// at the request queues, W poison and data check at the W buffer intake, RPOISON and RDATACHK
// from the R buffer. Without it the AXI5 fields are tied and ignored.
// Latency at zero load: AW or AR accepted in cycle t reaches the flit port in cycle t+3; a
// response flit taken in cycle t is on the AXI port in t+1.
// Throughput: one request per cycle into the issue stage, one flit per cycle per class into
// the flit port, one R and one W beat per cycle on the AXI port.
`include "ori_assert.svh"

module ori_ni_mi #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite       = 1'b0,                  // AXI4-Lite variant
    parameter  bit            Axi5       = 1'b0,                  // AXI5 poison, data check
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    parameter  type           ni_flit_t  = logic,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // AXI4 subordinate port (NoC clock side of the clock crossing)
    input  axi_req_t                                   axi_req_i,
    output axi_rsp_t                                   axi_rsp_o,
    // NI flit port, indexed by ori_pkg::msg_class_e
    output logic               [       NumClasses-1:0] inj_valid_o,
    input  logic               [       NumClasses-1:0] inj_ready_i,
    output ni_flit_t           [       NumClasses-1:0] inj_flit_o,
    input  logic               [       NumClasses-1:0] ej_valid_i,
    output logic               [       NumClasses-1:0] ej_ready_o,
    input  ni_flit_t           [       NumClasses-1:0] ej_flit_i,
    // Node registers (address regions)
    input  ori_pkg::node_req_t                         node_req_i,
    output ori_pkg::node_rsp_t                         node_rsp_o,
    // Timeout timebase (ori_cfg): one-cycle tick and the limit in ticks (0: off)
    input  logic                                       timeout_tick_i,
    input  logic               [ori_pkg::TimeoutW-1:0] timeout_limit_i,
    // Quiesce (level, from the clock crossing's fence) and its acknowledge (level)
    input  logic                                       quiesce_req_i,
    output logic                                       quiesce_ack_o,
    // Nothing outstanding or buffered, no timer running (NI clock gate)
    output logic                                       idle_o,
    // Performance events and quiesce status (counter node)
    output ori_pkg::mi_perf_t                          perf_o,
    output ori_pkg::ni_stat_t                          stat_o,
    // Events for counters and error logs
    output ori_pkg::ni_evt_t                           evt_o
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned NumTags = ori_pkg::NumTags;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned NumSlots = Cfg.mi_outstanding;
  localparam int unsigned SlotW = ori_pkg::clog2_min1(NumSlots);
  localparam int unsigned LenW = ori_pkg::AxiLenW;
  localparam int unsigned SizeW = ori_pkg::AxiSizeW;
  localparam int unsigned BurstW = ori_pkg::AxiBurstW;
  localparam int unsigned CacheW = ori_pkg::AxiCacheW;
  localparam int unsigned ProtW = ori_pkg::AxiProtW;
  localparam int unsigned QosW = ori_pkg::AxiQosW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned EpochW = ori_pkg::EpochW;
  localparam int unsigned StampW = ori_pkg::LatW + 4;
  localparam int unsigned RegionW = 4;  // AxREGION, not carried
  localparam int unsigned NumDir = 2;
  localparam int unsigned DirW = 0;  // index of the write direction (AW)
  localparam int unsigned DirR = 1;  // index of the read direction (AR)
  localparam int unsigned PoisonW = ori_pkg::axi_poison_w(Cfg);
  localparam int unsigned DataChkW = ori_pkg::axi_datachk_w(Cfg);
  localparam int unsigned AddrChkW = ori_pkg::axi_addrchk_w(Cfg);
  localparam int unsigned AxChanW = IdW + AddrW + LenW + SizeW + BurstW + 1 + CacheW + ProtW +
      QosW + RegionW + UserW + AddrChkW;
  localparam int unsigned WChanW = DataW + StrbW + 1 + UserW + PoisonW + DataChkW;
  localparam int unsigned RChanW = IdW + DataW + RespW + 1 + UserW + PoisonW + DataChkW;
  localparam int unsigned ReqW = 2 * AxChanW + WChanW + 5;
  localparam int unsigned RspW = (IdW + RespW + UserW) + RChanW + 5;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  // The AXI5 extensions exist on AXI4 interfaces only (AXI network interface specification).
  `ORI_ASSERT_INIT(Axi5NotLite, !(Axi5 && Lite))
  `ORI_ASSERT_INIT(AxiReqTypeWidth, $bits(axi_req_t) == ReqW)
  `ORI_ASSERT_INIT(AxiRspTypeWidth, $bits(axi_rsp_t) == RspW)
  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)
  `ORI_ASSERT_INIT(ClassIndices,
                   (ori_pkg::MsgRsp == 0) && (ori_pkg::MsgWdata == 1) && (ori_pkg::MsgReq == 2))

  // Address-channel request as the MI keeps it (AxREGION is not carried).
  typedef struct packed {
    logic [IdW-1:0]    id;
    logic [AddrW-1:0]  addr;
    logic [LenW-1:0]   len;
    logic [SizeW-1:0]  size;
    logic [BurstW-1:0] burst;
    logic              lock;
    logic [CacheW-1:0] cache;
    logic [ProtW-1:0]  prot;
    logic [QosW-1:0]   qos;
    logic [UserW-1:0]  user;
  } ax_t;

  // Decoded request: destination, or local with the response it gets.
  typedef struct packed {
    ax_t               ax;
    logic [NodeW-1:0]  dest;
    logic              local_rsp;
    logic [RespW-1:0]  resp;
    logic              chk_err;    // AXI5 address check failed (local SLVERR, no proto_err)
    logic [StampW-1:0] stamp;
  } dec_t;

  logic [NumDir-1:0] ax_ready;
  logic [NumDir-1:0] addr_chk;
  logic [StampW-1:0] stamp_now;

  // ------------------------------------------------------------------------------------------
  // Request front end: AXI address channels (AXI4-Lite mapping), queues, decode stage
  // ------------------------------------------------------------------------------------------
  dec_t [NumDir-1:0] dec_q;
  logic [NumDir-1:0] dec_valid_q;
  logic [NumDir-1:0] issue;
  logic              front_empty;

  ori_ni_mi_req_front #(
      .Cfg      (Cfg),
      .Lite     (Lite),
      .Axi5     (Axi5),
      .axi_req_t(axi_req_t),
      .ax_t     (ax_t),
      .dec_t    (dec_t),
      .StampW   (StampW)
  ) u_req_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_i  (axi_req_i),
      .stamp_i    (stamp_now),
      .ax_ready_o (ax_ready),
      .addr_chk_o (addr_chk),
      .dec_valid_o(dec_valid_q),
      .dec_o      (dec_q),
      .issue_i    (issue),
      .node_req_i (node_req_i),
      .node_rsp_o (node_rsp_o),
      .empty_o    (front_empty)
  );

  // ------------------------------------------------------------------------------------------
  // Issue stage: tag lookup for both directions in parallel, response reservation, then one
  // grant per cycle.
  // ------------------------------------------------------------------------------------------
  logic [  NumDir-1:0][   IdW-1:0] lk_id;
  logic [  NumDir-1:0][ NodeW-1:0] lk_dest;
  logic [  NumDir-1:0]             lk_local;
  logic [  NumDir-1:0]             lk_hit;
  logic [  NumDir-1:0]             lk_conflict;
  logic [  NumDir-1:0][  TagW-1:0] lk_tag;
  logic                            slot_avail;
  logic [   SlotW-1:0]             free_slot;
  logic [  EpochW-1:0]             free_epoch;
  logic                            issue_dir;
  logic                            issue_valid;
  dec_t                            sel;
  logic [    TagW-1:0]             sel_tag;
  logic                            sel_hit;
  logic                            req_ready;
  logic                            ord_ready;
  logic                            lar_ready;
  logic                            local_ok;
  logic                            local_beat;
  logic                            resv_idle;
  logic                            b_done;
  logic                            r_done;
  logic                            r_last_done;
  logic                            issue_proto;
  logic                            issue_decerr;

  logic                            werr_set;
  logic [   SlotW-1:0]             werr_slot;
  logic                            wdone;
  logic [   SlotW-1:0]             wdone_slot;
  logic                            cpl_b;
  logic [   SlotW-1:0]             cpl_b_slot;
  logic                            cpl_b_werr;
  logic [  StampW-1:0]             cpl_b_stamp;
  logic                            cpl_r;
  logic [   SlotW-1:0]             cpl_r_slot;
  logic [  StampW-1:0]             cpl_r_stamp;
  logic [ NumTags-1:0][   IdW-1:0] tag_id;
  logic                            tags_idle;

  // Slot state toward the response path
  logic [NumSlots-1:0]             slot_valid;
  logic [NumSlots-1:0]             slot_head;
  logic [NumSlots-1:0]             slot_net;
  logic [NumSlots-1:0]             slot_dir;
  logic [NumSlots-1:0][  TagW-1:0] slot_tag;
  logic [NumSlots-1:0][  LenW-1:0] slot_len;
  logic [NumSlots-1:0]             slot_wdone;
  logic [NumSlots-1:0]             slot_answered;
  logic [NumSlots-1:0][EpochW-1:0] slot_epoch;
  logic [NumSlots-1:0][  BeatsW:0] slot_pos;

  // Answers (timeout and loss) between the tables, the response path and the local responder
  logic [ NumTags-1:0]             tag_busy;
  logic [ NumTags-1:0]             lost_req;
  logic                            r_beat;
  logic [   SlotW-1:0]             r_beat_slot;
  logic                            to_valid;
  logic                            to_ready;
  logic                            to_read;
  logic [   SlotW-1:0]             to_slot;
  logic [    TagW-1:0]             to_tag;
  logic [    LenW-1:0]             to_len;
  logic [ NumTags-1:0]             rsp_hold;
  logic                            timeout;
  logic                            lost;

  ori_ni_mi_issue #(
      .Cfg  (Cfg),
      .dec_t(dec_t)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dec_valid_i   (dec_valid_q),
      .dec_i         (dec_q),
      .lk_id_o       (lk_id),
      .lk_dest_o     (lk_dest),
      .lk_local_o    (lk_local),
      .lk_hit_i      (lk_hit),
      .lk_conflict_i (lk_conflict),
      .lk_tag_i      (lk_tag),
      .slot_avail_i  (slot_avail),
      .req_ready_i   (req_ready),
      .ord_ready_i   (ord_ready),
      .lar_ready_i   (lar_ready),
      .local_ok_o    (local_ok),
      .local_beat_i  (local_beat),
      .b_done_i      (b_done),
      .r_done_i      (r_done),
      .r_last_done_i (r_last_done),
      .resv_idle_o   (resv_idle),
      .issue_o       (issue),
      .issue_valid_o (issue_valid),
      .issue_dir_o   (issue_dir),
      .sel_o         (sel),
      .sel_tag_o     (sel_tag),
      .sel_hit_o     (sel_hit),
      .issue_proto_o (issue_proto),
      .issue_decerr_o(issue_decerr)
  );

  ori_ni_mi_tags #(
      .Cfg   (Cfg),
      .StampW(StampW)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_id_i        (lk_id),
      .lk_dest_i      (lk_dest),
      .lk_local_i     (lk_local),
      .lk_hit_o       (lk_hit),
      .lk_conflict_o  (lk_conflict),
      .lk_tag_o       (lk_tag),
      .slot_avail_o   (slot_avail),
      .free_slot_o    (free_slot),
      .free_epoch_o   (free_epoch),
      .alloc_i        (issue_valid),
      .alloc_dir_i    (issue_dir),
      .alloc_id_i     (sel.ax.id),
      .alloc_dest_i   (sel.dest),
      .alloc_local_i  (sel.local_rsp),
      .alloc_hit_i    (sel_hit),
      .alloc_tag_i    (sel_tag),
      .alloc_len_i    (sel.ax.len),
      .alloc_stamp_i  (sel.stamp),
      .werr_set_i     (werr_set),
      .werr_slot_i    (werr_slot),
      .wdone_i        (wdone),
      .wdone_slot_i   (wdone_slot),
      .cpl_b_i        (cpl_b),
      .cpl_b_slot_i   (cpl_b_slot),
      .cpl_b_werr_o   (cpl_b_werr),
      .cpl_b_stamp_o  (cpl_b_stamp),
      .cpl_r_i        (cpl_r),
      .cpl_r_slot_i   (cpl_r_slot),
      .cpl_r_stamp_o  (cpl_r_stamp),
      .tag_id_o       (tag_id),
      .slot_valid_o   (slot_valid),
      .slot_head_o    (slot_head),
      .slot_net_o     (slot_net),
      .slot_dir_o     (slot_dir),
      .slot_tag_o     (slot_tag),
      .slot_len_o     (slot_len),
      .slot_wdone_o   (slot_wdone),
      .slot_answered_o(slot_answered),
      .slot_epoch_o   (slot_epoch),
      .slot_pos_o     (slot_pos),
      .tick_i         (timeout_tick_i),
      .limit_i        (timeout_limit_i),
      .tag_busy_i     (tag_busy),
      .lost_req_i     (lost_req),
      .r_beat_i       (r_beat),
      .r_beat_slot_i  (r_beat_slot),
      .to_valid_o     (to_valid),
      .to_ready_i     (to_ready),
      .to_read_o      (to_read),
      .to_slot_o      (to_slot),
      .to_tag_o       (to_tag),
      .to_len_o       (to_len),
      .hold_o         (rsp_hold),
      .timeout_o      (timeout),
      .lost_o         (lost),
      .idle_o         (tags_idle)
  );

  // ------------------------------------------------------------------------------------------
  // AXI response handshakes (response reservation and performance outputs)
  // ------------------------------------------------------------------------------------------
  assign b_done      = axi_rsp_o.b_valid && axi_req_i.b_ready;
  assign r_done      = axi_rsp_o.r_valid && axi_req_i.r_ready;
  assign r_last_done = r_done && axi_rsp_o.r.last;

  // ------------------------------------------------------------------------------------------
  // Transmit side: request packer (VC2), W buffer and W packer (VC1)
  // ------------------------------------------------------------------------------------------
  logic             w_ready;
  logic             lbp_valid;
  logic             lbp_ready;
  logic [SlotW-1:0] lbp_slot;
  logic [ TagW-1:0] lbp_tag;
  logic [RespW-1:0] lbp_resp;
  logic             w_proto_err;
  logic             w_data_chk;
  logic             req_idle;
  logic             wpath_idle;

  ori_ni_mi_tx #(
      .Cfg      (Cfg),
      .Lite     (Lite),
      .Axi5     (Axi5),
      .dec_t    (dec_t),
      .ni_flit_t(ni_flit_t)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_valid_i  (issue_valid),
      .issue_dir_i    (issue_dir),
      .sel_i          (sel),
      .sel_tag_i      (sel_tag),
      .free_slot_i    (free_slot),
      .free_epoch_i   (free_epoch),
      .req_ready_o    (req_ready),
      .ord_ready_o    (ord_ready),
      .w_valid_i      (axi_req_i.w_valid),
      .w_ready_o      (w_ready),
      .w_data_i       (axi_req_i.w.data),
      .w_strb_i       (axi_req_i.w.strb),
      .w_last_i       (axi_req_i.w.last),
      .w_user_i       (axi_req_i.w.user),
      .w_poison_i     (axi_req_i.w.poison),
      .w_datachk_i    (axi_req_i.w.datachk),
      .req_inj_valid_o(inj_valid_o[ori_pkg::MsgReq]),
      .req_inj_ready_i(inj_ready_i[ori_pkg::MsgReq]),
      .req_inj_flit_o (inj_flit_o[ori_pkg::MsgReq]),
      .w_inj_valid_o  (inj_valid_o[ori_pkg::MsgWdata]),
      .w_inj_ready_i  (inj_ready_i[ori_pkg::MsgWdata]),
      .w_inj_flit_o   (inj_flit_o[ori_pkg::MsgWdata]),
      .lb_valid_o     (lbp_valid),
      .lb_ready_i     (lbp_ready),
      .lb_slot_o      (lbp_slot),
      .lb_tag_o       (lbp_tag),
      .lb_resp_o      (lbp_resp),
      .werr_set_o     (werr_set),
      .werr_slot_o    (werr_slot),
      .wdone_o        (wdone),
      .wdone_slot_o   (wdone_slot),
      .proto_err_o    (w_proto_err),
      .data_chk_o     (w_data_chk),
      .req_idle_o     (req_idle),
      .w_idle_o       (wpath_idle)
  );

  // ------------------------------------------------------------------------------------------
  // Responses: local responder, VC0 unpacker and merge into the B and R buffers
  // ------------------------------------------------------------------------------------------
  logic              lar_valid;
  logic              rsp_poison;
  logic              rsp_discard;
  logic              late_drop;
  logic [   IdW-1:0] b_id;
  logic [StampW-1:0] b_stamp;
  logic [   IdW-1:0] r_id;
  logic              r_last;
  logic              r_poison;
  logic              rsp_idle;

  assign lar_valid = issue_valid && (issue_dir == 1'(DirR)) && sel.local_rsp;

  ori_ni_mi_rsp_path #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .Axi5     (Axi5),
      .StampW   (StampW)
  ) u_rsp_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ej_valid_i     (ej_valid_i[ori_pkg::MsgRsp]),
      .ej_ready_o     (ej_ready_o[ori_pkg::MsgRsp]),
      .ej_flit_i      (ej_flit_i[ori_pkg::MsgRsp]),
      .slot_valid_i   (slot_valid),
      .slot_head_i    (slot_head),
      .slot_net_i     (slot_net),
      .slot_dir_i     (slot_dir),
      .slot_tag_i     (slot_tag),
      .slot_len_i     (slot_len),
      .slot_wdone_i   (slot_wdone),
      .slot_answered_i(slot_answered),
      .slot_epoch_i   (slot_epoch),
      .slot_pos_i     (slot_pos),
      .hold_i         (rsp_hold),
      .lost_req_o     (lost_req),
      .tag_busy_o     (tag_busy),
      .r_beat_o       (r_beat),
      .r_beat_slot_o  (r_beat_slot),
      .ar_valid_i     (lar_valid),
      .ar_ready_o     (lar_ready),
      .ar_slot_i      (free_slot),
      .ar_tag_i       (sel_tag),
      .ar_len_i       (sel.ax.len),
      .ar_resp_i      (sel.resp),
      .to_valid_i     (to_valid),
      .to_ready_o     (to_ready),
      .to_read_i      (to_read),
      .to_slot_i      (to_slot),
      .to_tag_i       (to_tag),
      .to_len_i       (to_len),
      .bp_valid_i     (lbp_valid),
      .bp_ready_o     (lbp_ready),
      .bp_slot_i      (lbp_slot),
      .bp_tag_i       (lbp_tag),
      .bp_resp_i      (lbp_resp),
      .local_ok_i     (local_ok),
      .local_beat_o   (local_beat),
      .tag_id_i       (tag_id),
      .cpl_b_o        (cpl_b),
      .cpl_b_slot_o   (cpl_b_slot),
      .cpl_b_werr_i   (cpl_b_werr),
      .cpl_b_stamp_i  (cpl_b_stamp),
      .cpl_r_o        (cpl_r),
      .cpl_r_slot_o   (cpl_r_slot),
      .b_valid_o      (axi_rsp_o.b_valid),
      .b_ready_i      (axi_req_i.b_ready),
      .b_id_o         (b_id),
      .b_resp_o       (axi_rsp_o.b.resp),
      .b_user_o       (axi_rsp_o.b.user),
      .b_stamp_o      (b_stamp),
      .r_valid_o      (axi_rsp_o.r_valid),
      .r_ready_i      (axi_req_i.r_ready),
      .r_id_o         (r_id),
      .r_data_o       (axi_rsp_o.r.data),
      .r_resp_o       (axi_rsp_o.r.resp),
      .r_poison_o     (r_poison),
      .r_datachk_o    (axi_rsp_o.r.datachk),
      .r_last_o       (r_last),
      .r_user_o       (axi_rsp_o.r.user),
      .poison_o       (rsp_poison),
      .discard_o      (rsp_discard),
      .late_drop_o    (late_drop),
      .idle_o         (rsp_idle)
  );

  // AXI4-Lite has no ID and no RLAST: ID 0 and RLAST on every beat (every read is one beat).
  assign axi_rsp_o.aw_ready = ax_ready[DirW];
  assign axi_rsp_o.ar_ready = ax_ready[DirR];
  assign axi_rsp_o.w_ready  = w_ready;
  assign axi_rsp_o.b.id     = Lite ? '0 : b_id;
  assign axi_rsp_o.r.id     = Lite ? '0 : r_id;
  assign axi_rsp_o.r.last   = Lite ? 1'b1 : r_last;

  // AXI5 RPOISON: the network poisons whole beats, so every bit of the field follows the beat
  // (0 without Axi5; RDATACHK is 0 then too).
  assign axi_rsp_o.r.poison = {PoisonW{r_poison}};

  // ------------------------------------------------------------------------------------------
  // Unused flit port channels: nothing is sent on VC0, and VC1 and VC2 carry no traffic toward
  // an MI. A flit that arrives there anyway is drained and its packet counted as discarded.
  // ------------------------------------------------------------------------------------------
  logic [1:0] stray_head;

  assign inj_valid_o[ori_pkg::MsgRsp] = 1'b0;
  assign inj_flit_o[ori_pkg::MsgRsp] = '0;
  assign ej_ready_o[ori_pkg::MsgWdata] = 1'b1;
  assign ej_ready_o[ori_pkg::MsgReq] = 1'b1;
  assign stray_head[0] = ej_valid_i[ori_pkg::MsgWdata] && ej_flit_i[ori_pkg::MsgWdata].head;
  assign stray_head[1] = ej_valid_i[ori_pkg::MsgReq] && ej_flit_i[ori_pkg::MsgReq].head;

  logic unused_stray;
  assign unused_stray = (^ej_flit_i[ori_pkg::MsgWdata]) ^ (^ej_flit_i[ori_pkg::MsgReq]) ^
      inj_ready_i[ori_pkg::MsgRsp];

  // ------------------------------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------------------------------
  logic events_idle;

  ori_ni_mi_events #(
      .Axi5(Axi5)
  ) u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timeout_i     (timeout),
      .lost_i        (lost),
      .late_drop_i   (late_drop),
      .issue_proto_i (issue_proto),
      .w_proto_i     (w_proto_err),
      .issue_decerr_i(issue_decerr),
      .poison_i      (rsp_poison),
      .rsp_discard_i (rsp_discard),
      .stray_head_i  (stray_head),
      .data_chk_i    (w_data_chk),
      .addr_chk_i    (addr_chk),
      .evt_o         (evt_o),
      .idle_o        (events_idle)
  );

  // ------------------------------------------------------------------------------------------
  // Performance outputs, idle, quiesce
  // ------------------------------------------------------------------------------------------
  logic perf_idle;
  logic port_idle;

  ori_ni_mi_perf #(
      .Cfg   (Cfg),
      .StampW(StampW)
  ) u_perf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_o      (stamp_now),
      .r_cpl_i      (cpl_r),
      .r_cpl_stamp_i(cpl_r_stamp),
      .r_last_done_i(r_last_done),
      .b_done_i     (b_done),
      .b_stamp_i    (b_stamp),
      .perf_o       (perf_o),
      .idle_o       (perf_idle)
  );

  // No AXI valid at the port: the W crossing and the address crossings are empty.
  assign port_idle = !axi_req_i.aw_valid && !axi_req_i.ar_valid && !axi_req_i.w_valid;
  assign idle_o = port_idle && front_empty && tags_idle && req_idle && wpath_idle &&
      rsp_idle && resv_idle && events_idle && perf_idle;

  ori_ni_mi_quiesce u_quiesce (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .quiesce_req_i(quiesce_req_i),
      .idle_i       (idle_o),
      .quiesce_ack_o(quiesce_ack_o),
      .stat_o       (stat_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(LarPushWhenReady, lar_valid |-> lar_ready, clk_i, rst_ni)
  `ORI_ASSERT(BRespHeld, (axi_rsp_o.b_valid && !axi_req_i.b_ready) |=> axi_rsp_o.b_valid, clk_i,
              rst_ni)
  `ORI_ASSERT(RRespHeld, (axi_rsp_o.r_valid && !axi_req_i.r_ready) |=> axi_rsp_o.r_valid, clk_i,
              rst_ni)

endmodule
