// ori_ni_mi_tx: transmit side of the manager interface, fed by the issue stage: the request
// packer (ori_ni_mi_req_pack, VC2) takes every issued network request, and the write-data
// path (ori_ni_mi_wpath, VC1) takes every issued AW into its W order queue and the AXI W
// channel into its W buffer. A local AW (DECERR or SLVERR) gets its B from the write-data path
// once its last W beat is taken.
// Handshakes: issue_valid_i is a one-cycle push into the request queue (network request) and
// the W order queue (AW); the issue stage grants only while req_ready_o and ord_ready_o allow
// it (asserted here). w_valid_i/w_ready_o (registered not-full flag); inj_valid_o/inj_ready_i
// per class; lb_valid_o/lb_ready_i.
// Latency: as the two units (a request issued in cycle t offers its first VC2 flit in cycle
// t+1; a burst's head flit on VC1 in the cycle the burst is complete in the W buffer).
`include "ori_assert.svh"

module ori_ni_mi_tx #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite      = 1'b0,
    parameter  bit            Axi5      = 1'b0,
    parameter  type           dec_t     = logic,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   DataW     = Cfg.axi_data_w,
    localparam int unsigned   StrbW     = Cfg.axi_data_w / 8,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   RespW     = ori_pkg::AxiRespW,
    localparam int unsigned   EpochW    = ori_pkg::EpochW,
    localparam int unsigned   SlotW     = ori_pkg::clog2_min1(Cfg.mi_outstanding),
    localparam int unsigned   PoisW     = ori_pkg::axi_poison_w(Cfg)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Issued request (issue stage) and the slot and epoch it was given (tag table)
    input  logic                  issue_valid_i,
    input  logic                  issue_dir_i,      // 0 AW, 1 AR
    input  dec_t                  sel_i,
    input  logic     [  TagW-1:0] sel_tag_i,
    input  logic     [ SlotW-1:0] free_slot_i,
    input  logic     [EpochW-1:0] free_epoch_i,
    output logic                  req_ready_o,      // request queue (VC2) not full
    output logic                  ord_ready_o,      // W order queue not full
    // AXI W channel (NoC clock side of the clock crossing)
    input  logic                  w_valid_i,
    output logic                  w_ready_o,
    input  logic     [ DataW-1:0] w_data_i,
    input  logic     [ StrbW-1:0] w_strb_i,
    input  logic                  w_last_i,
    input  logic     [ UserW-1:0] w_user_i,
    input  logic     [ PoisW-1:0] w_poison_i,       // AXI5 WPOISON
    input  logic     [ StrbW-1:0] w_datachk_i,      // AXI5 WDATACHK
    // VC2 injection channel of the flit port (requests)
    output logic                  req_inj_valid_o,
    input  logic                  req_inj_ready_i,
    output ni_flit_t              req_inj_flit_o,
    // VC1 injection channel of the flit port (write data)
    output logic                  w_inj_valid_o,
    input  logic                  w_inj_ready_i,
    output ni_flit_t              w_inj_flit_o,
    // Local write response (toward the local responder)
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
    // Events and status
    output logic                  proto_err_o,      // WLAST mismatch
    output logic                  data_chk_o,       // AXI5: a beat taken failed its data check
    output logic                  req_idle_o,       // request queue empty
    output logic                  w_idle_o          // W buffer empty, no AW waiting for its W
);

  localparam int unsigned DirW = 0;  // issue_dir_i of the write direction (AW)

  logic req_valid;
  logic ord_valid;

  // A network request goes to the request queue; every AW, local or not, to the W order queue
  // (a local AW's W beats are taken and dropped there).
  assign req_valid = issue_valid_i && !sel_i.local_rsp;
  assign ord_valid = issue_valid_i && (issue_dir_i == 1'(DirW));

  // The ID and stamp stay in the tag table; the address check result in the issue stage.
  logic unused_sel;
  assign unused_sel = (^sel_i.ax.id) ^ (^sel_i.stamp) ^ sel_i.chk_err;

  // ------------------------------------------------------------------------------------------
  // Request packer (VC2)
  // ------------------------------------------------------------------------------------------
  ori_ni_mi_req_pack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t)
  ) u_req_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (req_valid),
      .ready_o    (req_ready_o),
      .read_i     (issue_dir_i),
      .tag_i      (sel_tag_i),
      .slot_i     (ori_pkg::SlotW'(free_slot_i)),
      .epoch_i    (free_epoch_i),
      .dest_i     (sel_i.dest),
      .len_i      (sel_i.ax.len),
      .size_i     (sel_i.ax.size),
      .burst_i    (sel_i.ax.burst),
      .lock_i     (sel_i.ax.lock),
      .cache_i    (sel_i.ax.cache),
      .prot_i     (sel_i.ax.prot),
      .qos_i      (sel_i.ax.qos),
      .user_i     (sel_i.ax.user),
      .addr_i     (sel_i.ax.addr),
      .inj_valid_o(req_inj_valid_o),
      .inj_ready_i(req_inj_ready_i),
      .inj_flit_o (req_inj_flit_o),
      .idle_o     (req_idle_o)
  );

  // ------------------------------------------------------------------------------------------
  // Write data: W buffer and W packer (VC1)
  // ------------------------------------------------------------------------------------------
  ori_ni_mi_wpath #(
      .Cfg      (Cfg),
      .Lite     (Lite),
      .Axi5     (Axi5),
      .ni_flit_t(ni_flit_t)
  ) u_wpath (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .w_valid_i   (w_valid_i),
      .w_ready_o   (w_ready_o),
      .w_data_i    (w_data_i),
      .w_strb_i    (w_strb_i),
      .w_last_i    (w_last_i),
      .w_user_i    (w_user_i),
      .w_poison_i  (w_poison_i),
      .w_datachk_i (w_datachk_i),
      .ord_valid_i (ord_valid),
      .ord_ready_o (ord_ready_o),
      .ord_slot_i  (free_slot_i),
      .ord_epoch_i (free_epoch_i),
      .ord_tag_i   (sel_tag_i),
      .ord_dest_i  (sel_i.dest),
      .ord_len_i   (sel_i.ax.len),
      .ord_local_i (sel_i.local_rsp),
      .ord_resp_i  (sel_i.resp),
      .inj_valid_o (w_inj_valid_o),
      .inj_ready_i (w_inj_ready_i),
      .inj_flit_o  (w_inj_flit_o),
      .lb_valid_o  (lb_valid_o),
      .lb_ready_i  (lb_ready_i),
      .lb_slot_o   (lb_slot_o),
      .lb_tag_o    (lb_tag_o),
      .lb_resp_o   (lb_resp_o),
      .werr_set_o  (werr_set_o),
      .werr_slot_o (werr_slot_o),
      .wdone_o     (wdone_o),
      .wdone_slot_o(wdone_slot_o),
      .proto_err_o (proto_err_o),
      .data_chk_o  (data_chk_o),
      .idle_o      (w_idle_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions: the issue stage grants only into queues with room
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(ReqPushWhenReady, req_valid |-> req_ready_o, clk_i, rst_ni)
  `ORI_ASSERT(OrdPushWhenReady, ord_valid |-> ord_ready_o, clk_i, rst_ni)

endmodule
