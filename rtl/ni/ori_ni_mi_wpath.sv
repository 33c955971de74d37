// ori_ni_mi_wpath: write-data path of the manager interface: the W buffer (ori_ni_mi_wbuf,
// two bursts, written whether or not the AW has arrived) and the W packer (ori_ni_mi_w_pack:
// W order queue written at AW issue, VC1 packets in AW order, store-and-forward, WLAST
// mismatch handling, W done of each network write, the local B of a local write after its
// last beat). With Axi5 a beat with WPOISON or a failed WDATACHK is stored with a poison flag
// and its flits leave poisoned; a failed data check also pulses data_chk_o (at the intake).
// Handshakes: w_valid_i/w_ready_o (registered not-full flag); ord_valid_i/ord_ready_o;
// inj_valid_o/inj_ready_i; lb_valid_o/lb_ready_i. Latency: as ori_ni_mi_w_pack (the head flit
// in the cycle the burst is complete, the next head right after the tail).
`include "ori_assert.svh"

module ori_ni_mi_wpath #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite      = 1'b0,
    parameter  bit            Axi5      = 1'b0,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   DataW     = Cfg.axi_data_w,
    localparam int unsigned   StrbW     = Cfg.axi_data_w / 8,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   RespW     = ori_pkg::AxiRespW,
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(Cfg.mi_outstanding),
    localparam int unsigned   PoisW     = ori_pkg::axi_poison_w(Cfg)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // AXI W channel (NoC clock side of the clock crossing)
    input  logic                  w_valid_i,
    output logic                  w_ready_o,
    input  logic     [ DataW-1:0] w_data_i,
    input  logic     [ StrbW-1:0] w_strb_i,
    input  logic                  w_last_i,
    input  logic     [ UserW-1:0] w_user_i,
    input  logic     [ PoisW-1:0] w_poison_i,    // AXI5 WPOISON
    input  logic     [ StrbW-1:0] w_datachk_i,   // AXI5 WDATACHK
    // W order queue, written at AW issue
    input  logic                  ord_valid_i,
    output logic                  ord_ready_o,
    input  logic     [ SlotW-1:0] ord_slot_i,
    input  logic     [EpochW-1:0] ord_epoch_i,
    input  logic     [  TagW-1:0] ord_tag_i,
    input  logic     [ NodeW-1:0] ord_dest_i,
    input  logic     [  LenW-1:0] ord_len_i,
    input  logic                  ord_local_i,
    input  logic     [ RespW-1:0] ord_resp_i,
    // VC1 injection channel of the flit port
    output logic                  inj_valid_o,
    input  logic                  inj_ready_i,
    output ni_flit_t              inj_flit_o,
    // Local write response
    output logic                  lb_valid_o,
    input  logic                  lb_ready_i,
    output logic     [ SlotW-1:0] lb_slot_o,
    output logic     [  TagW-1:0] lb_tag_o,
    output logic     [ RespW-1:0] lb_resp_o,
    // Outstanding table: W error mark; W data of a network write all taken
    output logic                  werr_set_o,
    output logic     [ SlotW-1:0] werr_slot_o,
    output logic                  wdone_o,
    output logic     [ SlotW-1:0] wdone_slot_o,
    // Event and status
    output logic                  proto_err_o,
    output logic                  data_chk_o,    // AXI5: a beat taken failed its data check
    output logic                  idle_o         // W buffer empty, no AW waiting for its W
);

  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned StrbIdxW = ori_pkg::clog2_min1(ori_pkg::MaxBurstBeats * StrbW / FlitW);

  logic                wb_head_valid;
  logic [   DataW-1:0] wb_pop_data;
  logic [   UserW-1:0] wb_head_user;
  logic                wb_head_last;
  logic                wb_pop;
  logic [  BeatsW-1:0] wb_len;
  logic                wb_complete;
  logic                wb_partial;
  logic                wb_mismatch;
  logic [StrbIdxW-1:0] wb_strb_idx;
  logic [   FlitW-1:0] wb_strb_flit;
  logic                wb_empty;
  logic                wpack_idle;
  logic                wb_pop_poison;
  logic                w_poison;

  // AXI5 intake check: a beat is poisoned by any WPOISON bit or any failed lane (every lane,
  // whatever its strobe); the data check failure is an event of its own.
  if (Axi5) begin : g_w_chk
    logic [StrbW-1:0] lane_fail;
    logic             chk_fail;

    ori_byte_parity_chk #(
        .Width(DataW)
    ) u_w_chk (
        .data_i(w_data_i),
        .chk_i (w_datachk_i),
        .fail_o(lane_fail),
        .any_o (chk_fail)
    );

    logic unused_lane_fail;
    assign unused_lane_fail = ^lane_fail;

    assign w_poison         = (|w_poison_i) || chk_fail;
    assign data_chk_o       = w_valid_i && w_ready_o && chk_fail;
  end else begin : g_no_w_chk
    assign w_poison   = 1'b0;
    assign data_chk_o = 1'b0;

    logic unused_w_chk;
    assign unused_w_chk = (^w_poison_i) ^ (^w_datachk_i);
  end

  ori_ni_mi_wbuf #(
      .Cfg (Cfg),
      .Lite(Lite),
      .Axi5(Axi5)
  ) u_wbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .w_valid_i   (w_valid_i),
      .w_ready_o   (w_ready_o),
      .w_data_i    (w_data_i),
      .w_strb_i    (w_strb_i),
      .w_last_i    (w_last_i),
      .w_user_i    (w_user_i),
      .w_poison_i  (w_poison),
      .head_valid_o(wb_head_valid),
      .head_user_o (wb_head_user),
      .head_last_o (wb_head_last),
      .pop_i       (wb_pop),
      .pop_data_o  (wb_pop_data),
      .pop_poison_o(wb_pop_poison),
      .len_i       (wb_len),
      .complete_o  (wb_complete),
      .partial_o   (wb_partial),
      .mismatch_o  (wb_mismatch),
      .strb_idx_i  (wb_strb_idx),
      .strb_flit_o (wb_strb_flit),
      .empty_o     (wb_empty)
  );

  ori_ni_mi_w_pack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t)
  ) u_w_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ord_valid_i    (ord_valid_i),
      .ord_ready_o    (ord_ready_o),
      .ord_slot_i     (ord_slot_i),
      .ord_tag_i      (ord_tag_i),
      .ord_dest_i     (ord_dest_i),
      .ord_len_i      (ord_len_i),
      .ord_epoch_i    (ord_epoch_i),
      .ord_local_i    (ord_local_i),
      .ord_resp_i     (ord_resp_i),
      .wb_head_valid_i(wb_head_valid),
      .wb_pop_data_i  (wb_pop_data),
      .wb_pop_poison_i(wb_pop_poison),
      .wb_head_user_i (wb_head_user),
      .wb_head_last_i (wb_head_last),
      .wb_pop_o       (wb_pop),
      .wb_len_o       (wb_len),
      .wb_complete_i  (wb_complete),
      .wb_partial_i   (wb_partial),
      .wb_mismatch_i  (wb_mismatch),
      .wb_strb_idx_o  (wb_strb_idx),
      .wb_strb_flit_i (wb_strb_flit),
      .inj_valid_o    (inj_valid_o),
      .inj_ready_i    (inj_ready_i),
      .inj_flit_o     (inj_flit_o),
      .lb_valid_o     (lb_valid_o),
      .lb_ready_i     (lb_ready_i),
      .lb_slot_o      (lb_slot_o),
      .lb_tag_o       (lb_tag_o),
      .lb_resp_o      (lb_resp_o),
      .werr_set_o     (werr_set_o),
      .werr_slot_o    (werr_slot_o),
      .wdone_o        (wdone_o),
      .wdone_slot_o   (wdone_slot_o),
      .proto_err_o    (proto_err_o),
      .idle_o         (wpack_idle)
  );

  assign idle_o = wb_empty && wpack_idle;

  `ORI_ASSERT(WdoneNotWithLocalB, !(wdone_o && lb_valid_o), clk_i, rst_ni)

endmodule
