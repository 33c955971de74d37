// ori_ni_mi_rsp_path: response side of the manager interface: the local responder
// (ori_ni_mi_local_rsp: DECERR and SLVERR of local requests, timeout and loss answers) and the
// response merge (ori_ni_mi_rsp_merge: VC0 unpacker, parked B, B and R buffers toward the AXI
// port). The beats of a local read take R-buffer space one by one (local_ok_i, counted by the
// reservation as local_beat_o); the beats of a timeout or loss answer use the reservation of
// the network read they stand for.
// Handshakes: valid/ready on every port. Latency: a response flit taken in cycle t is offered
// on the AXI port in t+1 (empty buffers; see ori_ni_mi_rbuf for the R buffer in RAM).
`include "ori_assert.svh"

module ori_ni_mi_rsp_path #(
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
    // Local read requests from the issue stage
    input  logic                                ar_valid_i,
    output logic                                ar_ready_o,
    input  logic     [   SlotW-1:0]             ar_slot_i,
    input  logic     [    TagW-1:0]             ar_tag_i,
    input  logic     [    LenW-1:0]             ar_len_i,
    input  logic     [   RespW-1:0]             ar_resp_i,
    // Timeout and loss answers
    input  logic                                to_valid_i,
    output logic                                to_ready_o,
    input  logic                                to_read_i,
    input  logic     [   SlotW-1:0]             to_slot_i,
    input  logic     [    TagW-1:0]             to_tag_i,
    input  logic     [    LenW-1:0]             to_len_i,
    // Local write responses from the W packer
    input  logic                                bp_valid_i,
    output logic                                bp_ready_o,
    input  logic     [   SlotW-1:0]             bp_slot_i,
    input  logic     [    TagW-1:0]             bp_tag_i,
    input  logic     [   RespW-1:0]             bp_resp_i,
    // Reservation: a free R beat for a local read's beat; a local read's beat enters
    input  logic                                local_ok_i,
    output logic                                local_beat_o,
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
    output logic     [  StampW-1:0]             b_stamp_o,
    output logic                                r_valid_o,
    input  logic                                r_ready_i,
    output logic     [     IdW-1:0]             r_id_o,
    output logic     [   DataW-1:0]             r_data_o,
    output logic     [   RespW-1:0]             r_resp_o,
    output logic                                r_poison_o,
    output logic     [ DataW/8-1:0]             r_datachk_o,
    output logic                                r_last_o,
    output logic     [   UserW-1:0]             r_user_o,
    // Events and status
    output logic                                poison_o,
    output logic                                discard_o,
    output logic                                late_drop_o,
    output logic                                idle_o
);

  logic             lb_valid;
  logic             lb_ready;
  logic [SlotW-1:0] lb_slot;
  logic [ TagW-1:0] lb_tag;
  logic [RespW-1:0] lb_resp;
  logic             lr_valid;
  logic             lr_ready;
  logic             lr_gate;
  logic [SlotW-1:0] lr_slot;
  logic [ TagW-1:0] lr_tag;
  logic [RespW-1:0] lr_resp;
  logic             lr_last;
  logic             lr_resv;
  logic             merge_lr_ready;
  logic             local_idle;
  logic             merge_idle;

  assign lr_gate      = lr_resv || local_ok_i;
  assign lr_ready     = merge_lr_ready && lr_gate;
  assign local_beat_o = lr_valid && lr_ready && !lr_resv;

  ori_ni_mi_local_rsp #(
      .SlotW(SlotW)
  ) u_local_rsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ar_valid_i(ar_valid_i),
      .ar_ready_o(ar_ready_o),
      .ar_slot_i (ar_slot_i),
      .ar_tag_i  (ar_tag_i),
      .ar_len_i  (ar_len_i),
      .ar_resp_i (ar_resp_i),
      .to_valid_i(to_valid_i),
      .to_ready_o(to_ready_o),
      .to_read_i (to_read_i),
      .to_slot_i (to_slot_i),
      .to_tag_i  (to_tag_i),
      .to_len_i  (to_len_i),
      .bp_valid_i(bp_valid_i),
      .bp_ready_o(bp_ready_o),
      .bp_slot_i (bp_slot_i),
      .bp_tag_i  (bp_tag_i),
      .bp_resp_i (bp_resp_i),
      .b_valid_o (lb_valid),
      .b_ready_i (lb_ready),
      .b_slot_o  (lb_slot),
      .b_tag_o   (lb_tag),
      .b_resp_o  (lb_resp),
      .r_valid_o (lr_valid),
      .r_ready_i (lr_ready),
      .r_slot_o  (lr_slot),
      .r_tag_o   (lr_tag),
      .r_resp_o  (lr_resp),
      .r_last_o  (lr_last),
      .r_resv_o  (lr_resv),
      .idle_o    (local_idle)
  );

  ori_ni_mi_rsp_merge #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t),
      .Axi5     (Axi5),
      .StampW   (StampW)
  ) u_rsp_merge (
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
      .r_beat_o       (r_beat_o),
      .r_beat_slot_o  (r_beat_slot_o),
      .lb_valid_i     (lb_valid),
      .lb_ready_o     (lb_ready),
      .lb_slot_i      (lb_slot),
      .lb_tag_i       (lb_tag),
      .lb_resp_i      (lb_resp),
      .lr_valid_i     (lr_valid && lr_gate),
      .lr_ready_o     (merge_lr_ready),
      .lr_slot_i      (lr_slot),
      .lr_tag_i       (lr_tag),
      .lr_resp_i      (lr_resp),
      .lr_last_i      (lr_last),
      .tag_id_i       (tag_id_i),
      .cpl_b_o        (cpl_b_o),
      .cpl_b_slot_o   (cpl_b_slot_o),
      .cpl_b_werr_i   (cpl_b_werr_i),
      .cpl_b_stamp_i  (cpl_b_stamp_i),
      .cpl_r_o        (cpl_r_o),
      .cpl_r_slot_o   (cpl_r_slot_o),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_id_o         (b_id_o),
      .b_resp_o       (b_resp_o),
      .b_user_o       (b_user_o),
      .b_stamp_o      (b_stamp_o),
      .r_valid_o      (r_valid_o),
      .r_ready_i      (r_ready_i),
      .r_id_o         (r_id_o),
      .r_data_o       (r_data_o),
      .r_resp_o       (r_resp_o),
      .r_poison_o     (r_poison_o),
      .r_datachk_o    (r_datachk_o),
      .r_last_o       (r_last_o),
      .r_user_o       (r_user_o),
      .poison_o       (poison_o),
      .discard_o      (discard_o),
      .late_drop_o    (late_drop_o),
      .idle_o         (merge_idle)
  );

  assign idle_o = local_idle && merge_idle;

  `ORI_ASSERT(LocalBeatWhenFree, local_beat_o |-> local_ok_i, clk_i, rst_ni)

endmodule
