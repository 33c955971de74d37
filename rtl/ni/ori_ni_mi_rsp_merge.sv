// ori_ni_mi_rsp_merge: response path of the manager interface. Holds the VC0 unpacker
// (ori_ni_mi_rsp_unpack) and joins its B and R streams with the local responder's, looks up
// the AXI ID of each response's tag and writes it into a two-entry B or R output queue toward
// the AXI port (ori_ni_mi_rsp_queue: round-robin arbiter and queue, one per channel).
// B: round-robin per response; a B whose write was marked with a WLAST mismatch answers SLVERR.
// R: round-robin per packet: a network R packet or a local read burst keeps the channel to its
// final beat. Beats of different AXI IDs may interleave at packet boundaries (AXI4 allows read
// data interleaving across IDs); beats of one ID never do, since a tag is active toward one
// destination at a time.
// Completion: the tag table is told when a B or a final R beat (RLAST) enters its output queue.
// Responses of one tag stay in order behind that point, so the tag may be reused at once.
// Handshakes: valid/ready on every port; the output queues' ready is their registered not-full
// flag, so no AXI ready reaches the network side in the same cycle. Latency: one cycle.
`include "ori_assert.svh"

module ori_ni_mi_rsp_merge #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   NumTags   = ori_pkg::NumTags,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   IdW       = Cfg.axi_id_w,
    localparam int unsigned   DataW     = Cfg.axi_data_w,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   RespW     = ori_pkg::AxiRespW
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // VC0 ejection channel of the flit port
    input  logic                            ej_valid_i,
    output logic                            ej_ready_o,
    input  ni_flit_t                        ej_flit_i,
    // Tag state for the unpacker
    input  logic     [NumTags-1:0]          tag_active_i,
    input  logic     [NumTags-1:0]          tag_dir_i,
    input  logic     [NumTags-1:0]          tag_local_i,
    // Timeout: drop marks and holds by tag, busy tags, delivered network R beats
    input  logic     [NumTags-1:0]          drop_mark_i,
    input  logic     [NumTags-1:0]          hold_i,
    output logic                            drop_use_o,
    output logic     [   TagW-1:0]          drop_use_tag_o,
    output logic     [NumTags-1:0]          tag_busy_o,
    output logic                            r_beat_o,
    output logic     [   TagW-1:0]          r_beat_tag_o,
    output logic                            r_beat_last_o,
    // Local B
    input  logic                            lb_valid_i,
    output logic                            lb_ready_o,
    input  logic     [   TagW-1:0]          lb_tag_i,
    input  logic     [  RespW-1:0]          lb_resp_i,
    // Local R
    input  logic                            lr_valid_i,
    output logic                            lr_ready_o,
    input  logic     [   TagW-1:0]          lr_tag_i,
    input  logic     [  RespW-1:0]          lr_resp_i,
    input  logic                            lr_last_i,
    // Tag table
    input  logic     [NumTags-1:0][IdW-1:0] tag_id_i,
    output logic                            cpl_b_o,
    output logic     [   TagW-1:0]          cpl_b_tag_o,
    input  logic                            cpl_b_werr_i,
    output logic                            cpl_r_o,
    output logic     [   TagW-1:0]          cpl_r_tag_o,
    // AXI B and R (NoC clock side of the clock crossing)
    output logic                            b_valid_o,
    input  logic                            b_ready_i,
    output logic     [    IdW-1:0]          b_id_o,
    output logic     [  RespW-1:0]          b_resp_o,
    output logic     [  UserW-1:0]          b_user_o,
    output logic                            r_valid_o,
    input  logic                            r_ready_i,
    output logic     [    IdW-1:0]          r_id_o,
    output logic     [  DataW-1:0]          r_data_o,
    output logic     [  RespW-1:0]          r_resp_o,
    output logic                            r_last_o,
    output logic     [  UserW-1:0]          r_user_o,
    // Events
    output logic                            poison_o,
    output logic                            discard_o,
    output logic                            late_drop_o
);

  localparam int unsigned NumSrc = 2;
  localparam int unsigned SrcNet = 0;
  localparam int unsigned SrcLocal = 1;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [RespW-1:0] resp;
    logic [UserW-1:0] user;
  } b_out_t;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [DataW-1:0] data;
    logic [RespW-1:0] resp;
    logic             last;
    logic [UserW-1:0] user;
  } r_out_t;

  // ------------------------------------------------------------------------------------------
  // VC0 unpacker
  // ------------------------------------------------------------------------------------------
  logic             nb_valid;
  logic             nb_ready;
  logic [ TagW-1:0] nb_tag;
  logic [RespW-1:0] nb_resp;
  logic [UserW-1:0] nb_user;
  logic             nr_valid;
  logic             nr_ready;
  logic [ TagW-1:0] nr_tag;
  logic [DataW-1:0] nr_data;
  logic [RespW-1:0] nr_resp;
  logic             nr_last;
  logic             nr_end;
  logic [UserW-1:0] nr_user;

  ori_ni_mi_rsp_unpack #(
      .Cfg      (Cfg),
      .ni_flit_t(ni_flit_t)
  ) u_unpack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ej_valid_i    (ej_valid_i),
      .ej_ready_o    (ej_ready_o),
      .ej_flit_i     (ej_flit_i),
      .tag_active_i  (tag_active_i),
      .tag_dir_i     (tag_dir_i),
      .tag_local_i   (tag_local_i),
      .drop_mark_i   (drop_mark_i),
      .hold_i        (hold_i),
      .drop_use_o    (drop_use_o),
      .drop_use_tag_o(drop_use_tag_o),
      .tag_busy_o    (tag_busy_o),
      .b_valid_o     (nb_valid),
      .b_ready_i     (nb_ready),
      .b_tag_o       (nb_tag),
      .b_resp_o      (nb_resp),
      .b_user_o      (nb_user),
      .r_valid_o     (nr_valid),
      .r_ready_i     (nr_ready),
      .r_tag_o       (nr_tag),
      .r_data_o      (nr_data),
      .r_resp_o      (nr_resp),
      .r_last_o      (nr_last),
      .r_end_o       (nr_end),
      .r_user_o      (nr_user),
      .poison_o      (poison_o),
      .discard_o     (discard_o),
      .late_drop_o   (late_drop_o)
  );

  // Network R beats entering the queue, counted per tag by the timeout unit.
  assign r_beat_o      = nr_valid && nr_ready;
  assign r_beat_tag_o  = nr_tag;
  assign r_beat_last_o = nr_last;

  // ------------------------------------------------------------------------------------------
  // B: arbitrated per response
  // ------------------------------------------------------------------------------------------
  logic   [NumSrc-1:0] b_ready;
  logic                b_gnt_idx;
  logic                b_push;
  logic   [  TagW-1:0] b_sel_tag;
  logic   [ RespW-1:0] b_sel_resp;
  b_out_t              b_wr;
  b_out_t              b_rd;

  ori_ni_mi_rsp_queue #(
      .data_t(b_out_t),
      .Lock  (1'b0)
  ) u_b_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  ({lb_valid_i, nb_valid}),
      .ready_o  (b_ready),
      .end_i    ('1),
      .gnt_idx_o(b_gnt_idx),
      .push_o   (b_push),
      .wr_data_i(b_wr),
      .valid_o  (b_valid_o),
      .ready_i  (b_ready_i),
      .data_o   (b_rd)
  );

  assign nb_ready    = b_ready[SrcNet];
  assign lb_ready_o  = b_ready[SrcLocal];
  assign b_sel_tag   = b_gnt_idx ? lb_tag_i : nb_tag;
  assign b_sel_resp  = b_gnt_idx ? lb_resp_i : nb_resp;

  assign cpl_b_o     = b_push;
  assign cpl_b_tag_o = b_sel_tag;

  always_comb begin : b_build
    b_wr.id   = tag_id_i[b_sel_tag];
    b_wr.resp = cpl_b_werr_i ? ori_pkg::AxiRespSlverr : b_sel_resp;
    b_wr.user = b_gnt_idx ? '0 : nb_user;
  end

  assign b_id_o   = b_rd.id;
  assign b_resp_o = b_rd.resp;
  assign b_user_o = b_rd.user;

  // ------------------------------------------------------------------------------------------
  // R, locked to one source from the first to the final beat of a packet or local burst
  // ------------------------------------------------------------------------------------------
  logic   [NumSrc-1:0] r_ready;
  logic                r_gnt_idx;
  logic                r_push;
  logic   [  TagW-1:0] r_sel_tag;
  r_out_t              r_wr;
  r_out_t              r_rd;

  ori_ni_mi_rsp_queue #(
      .data_t(r_out_t),
      .Lock  (1'b1)
  ) u_r_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  ({lr_valid_i, nr_valid}),
      .ready_o  (r_ready),
      .end_i    ({lr_last_i, nr_end}),
      .gnt_idx_o(r_gnt_idx),
      .push_o   (r_push),
      .wr_data_i(r_wr),
      .valid_o  (r_valid_o),
      .ready_i  (r_ready_i),
      .data_o   (r_rd)
  );

  assign nr_ready   = r_ready[SrcNet];
  assign lr_ready_o = r_ready[SrcLocal];
  assign r_sel_tag  = r_gnt_idx ? lr_tag_i : nr_tag;

  always_comb begin : r_build
    r_wr.id   = tag_id_i[r_sel_tag];
    r_wr.data = r_gnt_idx ? '0 : nr_data;
    r_wr.resp = r_gnt_idx ? lr_resp_i : nr_resp;
    r_wr.last = r_gnt_idx ? lr_last_i : nr_last;
    r_wr.user = r_gnt_idx ? '0 : nr_user;
  end

  assign cpl_r_o     = r_push && r_wr.last;
  assign cpl_r_tag_o = r_sel_tag;

  assign r_id_o      = r_rd.id;
  assign r_data_o    = r_rd.data;
  assign r_resp_o    = r_rd.resp;
  assign r_last_o    = r_rd.last;
  assign r_user_o    = r_rd.user;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(RLastEndsPacket, (r_push && r_wr.last) |-> (r_gnt_idx ? lr_last_i : nr_end), clk_i,
              rst_ni)

endmodule
