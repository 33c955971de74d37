// ori_ni_mi_rsp_merge: response merge of the manager interface. Joins the network B and R
// streams of the unpacker with the local responder's, looks up the AXI ID of each response's
// tag and writes it into a two-entry B or R output queue toward the AXI port.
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
    parameter  ori_pkg::cfg_t Cfg     = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   NumTags = ori_pkg::NumTags,
    localparam int unsigned   TagW    = ori_pkg::TagW,
    localparam int unsigned   IdW     = Cfg.axi_id_w,
    localparam int unsigned   DataW   = Cfg.axi_data_w,
    localparam int unsigned   UserW   = Cfg.axi_user_w
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Network B
    input  logic                        nb_valid_i,
    output logic                        nb_ready_o,
    input  logic [   TagW-1:0]          nb_tag_i,
    input  logic [        1:0]          nb_resp_i,
    input  logic [  UserW-1:0]          nb_user_i,
    // Local B
    input  logic                        lb_valid_i,
    output logic                        lb_ready_o,
    input  logic [   TagW-1:0]          lb_tag_i,
    input  logic [        1:0]          lb_resp_i,
    // Network R
    input  logic                        nr_valid_i,
    output logic                        nr_ready_o,
    input  logic [   TagW-1:0]          nr_tag_i,
    input  logic [  DataW-1:0]          nr_data_i,
    input  logic [        1:0]          nr_resp_i,
    input  logic                        nr_last_i,
    input  logic                        nr_end_i,
    input  logic [  UserW-1:0]          nr_user_i,
    // Local R
    input  logic                        lr_valid_i,
    output logic                        lr_ready_o,
    input  logic [   TagW-1:0]          lr_tag_i,
    input  logic [        1:0]          lr_resp_i,
    input  logic                        lr_last_i,
    // Tag table
    input  logic [NumTags-1:0][IdW-1:0] tag_id_i,
    output logic                        cpl_b_o,
    output logic [   TagW-1:0]          cpl_b_tag_o,
    input  logic                        cpl_b_werr_i,
    output logic                        cpl_r_o,
    output logic [   TagW-1:0]          cpl_r_tag_o,
    // AXI B and R (NoC clock side of the clock crossing)
    output logic                        b_valid_o,
    input  logic                        b_ready_i,
    output logic [    IdW-1:0]          b_id_o,
    output logic [        1:0]          b_resp_o,
    output logic [  UserW-1:0]          b_user_o,
    output logic                        r_valid_o,
    input  logic                        r_ready_i,
    output logic [    IdW-1:0]          r_id_o,
    output logic [  DataW-1:0]          r_data_o,
    output logic [        1:0]          r_resp_o,
    output logic                        r_last_o,
    output logic [  UserW-1:0]          r_user_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);
  localparam int unsigned SrcNet = 0;
  localparam int unsigned SrcLocal = 1;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [1:0]       resp;
    logic [UserW-1:0] user;
  } b_out_t;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [DataW-1:0] data;
    logic [1:0]       resp;
    logic             last;
    logic [UserW-1:0] user;
  } r_out_t;

  // ------------------------------------------------------------------------------------------
  // B
  // ------------------------------------------------------------------------------------------
  logic   [       1:0] b_req;
  logic   [       1:0] b_gnt;
  logic                b_gnt_idx;
  logic                b_gnt_valid;
  logic                b_push;
  logic                b_q_ready;
  logic   [  TagW-1:0] b_sel_tag;
  logic   [       1:0] b_sel_resp;
  b_out_t              b_wr;
  b_out_t              b_rd;
  logic   [LevelW-1:0] b_level;

  assign b_req = {lb_valid_i, nb_valid_i};

  ori_rr_arb #(
      .NumReq   (2),
      .NumLevels(1)
  ) u_b_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (b_req),
      .prio_i     ('0),
      .update_i   (b_push),
      .gnt_o      (b_gnt),
      .gnt_idx_o  (b_gnt_idx),
      .gnt_valid_o(b_gnt_valid)
  );

  assign b_push      = b_gnt_valid && b_q_ready;
  assign nb_ready_o  = b_gnt[SrcNet] && b_q_ready;
  assign lb_ready_o  = b_gnt[SrcLocal] && b_q_ready;
  assign b_sel_tag   = b_gnt_idx ? lb_tag_i : nb_tag_i;
  assign b_sel_resp  = b_gnt_idx ? lb_resp_i : nb_resp_i;

  assign cpl_b_o     = b_push;
  assign cpl_b_tag_o = b_sel_tag;

  always_comb begin : b_build
    b_wr.id   = tag_id_i[b_sel_tag];
    b_wr.resp = cpl_b_werr_i ? ori_pkg::AxiRespSlverr : b_sel_resp;
    b_wr.user = b_gnt_idx ? '0 : nb_user_i;
  end

  ori_fifo #(
      .Depth (QueueDepth),
      .data_t(b_out_t)
  ) u_b_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(b_push),
      .wr_ready_o(b_q_ready),
      .wr_data_i (b_wr),
      .rd_valid_o(b_valid_o),
      .rd_ready_i(b_ready_i),
      .rd_data_o (b_rd),
      .level_o   (b_level)
  );

  assign b_id_o   = b_rd.id;
  assign b_resp_o = b_rd.resp;
  assign b_user_o = b_rd.user;

  // ------------------------------------------------------------------------------------------
  // R, locked to one source from the first to the final beat of a packet or local burst
  // ------------------------------------------------------------------------------------------
  logic   [       1:0] r_valid;
  logic   [       1:0] r_req;
  logic   [       1:0] r_gnt;
  logic                r_gnt_idx;
  logic                r_gnt_valid;
  logic                r_push;
  logic                r_q_ready;
  logic                r_sel_end;
  logic   [  TagW-1:0] r_sel_tag;
  logic                lock_q;
  logic                lock_d;
  logic                owner_q;
  logic                owner_d;
  r_out_t              r_wr;
  r_out_t              r_rd;
  logic   [LevelW-1:0] r_level;

  assign r_valid = {lr_valid_i, nr_valid_i};

  always_comb begin : r_request
    r_req = r_valid;
    if (lock_q) r_req = r_valid & (owner_q ? 2'b10 : 2'b01);
  end

  ori_rr_arb #(
      .NumReq   (2),
      .NumLevels(1)
  ) u_r_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (r_req),
      .prio_i     ('0),
      .update_i   (r_push),
      .gnt_o      (r_gnt),
      .gnt_idx_o  (r_gnt_idx),
      .gnt_valid_o(r_gnt_valid)
  );

  assign r_push     = r_gnt_valid && r_q_ready;
  assign nr_ready_o = r_gnt[SrcNet] && r_q_ready;
  assign lr_ready_o = r_gnt[SrcLocal] && r_q_ready;
  assign r_sel_tag  = r_gnt_idx ? lr_tag_i : nr_tag_i;
  assign r_sel_end  = r_gnt_idx ? lr_last_i : nr_end_i;

  always_comb begin : r_build
    r_wr.id   = tag_id_i[r_sel_tag];
    r_wr.data = r_gnt_idx ? '0 : nr_data_i;
    r_wr.resp = r_gnt_idx ? lr_resp_i : nr_resp_i;
    r_wr.last = r_gnt_idx ? lr_last_i : nr_last_i;
    r_wr.user = r_gnt_idx ? '0 : nr_user_i;
  end

  assign cpl_r_o     = r_push && r_wr.last;
  assign cpl_r_tag_o = r_sel_tag;

  always_comb begin : lock_next
    lock_d  = lock_q;
    owner_d = owner_q;
    if (r_push) begin
      lock_d  = !r_sel_end;
      owner_d = r_gnt_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : lock_reg
    if (!rst_ni) begin
      lock_q  <= 1'b0;
      owner_q <= 1'b0;
    end else begin
      lock_q  <= lock_d;
      owner_q <= owner_d;
    end
  end

  ori_fifo #(
      .Depth (QueueDepth),
      .data_t(r_out_t)
  ) u_r_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(r_push),
      .wr_ready_o(r_q_ready),
      .wr_data_i (r_wr),
      .rd_valid_o(r_valid_o),
      .rd_ready_i(r_ready_i),
      .rd_data_o (r_rd),
      .level_o   (r_level)
  );

  assign r_id_o   = r_rd.id;
  assign r_data_o = r_rd.data;
  assign r_resp_o = r_rd.resp;
  assign r_last_o = r_rd.last;
  assign r_user_o = r_rd.user;

  logic unused_level;
  assign unused_level = (^b_level) ^ (^r_level);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(BOutHeld, (b_valid_o && !b_ready_i) |=> (b_valid_o && $stable(b_rd)), clk_i, rst_ni)
  `ORI_ASSERT(ROutHeld, (r_valid_o && !r_ready_i) |=> (r_valid_o && $stable(r_rd)), clk_i, rst_ni)
  `ORI_ASSERT(RLockKeepsOwner, (lock_q && r_push) |-> (r_gnt_idx == owner_q), clk_i, rst_ni)
  `ORI_ASSERT(RLastEndsPacket, (r_push && r_wr.last) |-> r_sel_end, clk_i, rst_ni)

endmodule
