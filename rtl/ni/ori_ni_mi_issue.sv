// ori_ni_mi_issue: issue stage of the manager interface. Both decoded requests (one per
// direction, from the decode registers) are looked up in the tag table in parallel; a
// direction may issue when a slot is free, its (direction, ID) has no active tag toward another
// destination, its response is reserved (a B entry for an AW; for a network AR its beats and a
// read token, for a local AR a token) and its next queue has room (request queue for a network
// request, W order queue for every AW, local read queue for a local AR). A two-input
// round-robin grants one direction per cycle; the grant pops that decode register (issue_o)
// and selects the issued request, its tag and hit for the tag table and the next stages. The
// reservation counters (ori_ni_mi_resv) are updated by the grant and by the AXI B and R
// handshakes. Latency: combinational (decode register to grant); one request per cycle.
`include "ori_assert.svh"

module ori_ni_mi_issue #(
    parameter  ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter  type           dec_t  = logic,
    localparam int unsigned   NumDir = 2,
    localparam int unsigned   IdW    = Cfg.axi_id_w,
    localparam int unsigned   NodeW  = ori_pkg::node_w(Cfg),
    localparam int unsigned   TagW   = ori_pkg::TagW
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Decode registers of both directions (index 0 AW, 1 AR)
    input  logic [NumDir-1:0]            dec_valid_i,
    input  dec_t [NumDir-1:0]            dec_i,
    // Tag table lookup
    output logic [NumDir-1:0][  IdW-1:0] lk_id_o,
    output logic [NumDir-1:0][NodeW-1:0] lk_dest_o,
    output logic [NumDir-1:0]            lk_local_o,
    input  logic [NumDir-1:0]            lk_hit_i,
    input  logic [NumDir-1:0]            lk_conflict_i,
    input  logic [NumDir-1:0][ TagW-1:0] lk_tag_i,
    input  logic                         slot_avail_i,
    // Room in the next queues
    input  logic                         req_ready_i,    // request queue (VC2)
    input  logic                         ord_ready_i,    // W order queue
    input  logic                         lar_ready_i,    // local read queue
    // Response reservation: local responder and AXI B and R handshakes
    output logic                         local_ok_o,
    input  logic                         local_beat_i,
    input  logic                         b_done_i,
    input  logic                         r_done_i,
    input  logic                         r_last_done_i,
    output logic                         resv_idle_o,
    // Grant
    output logic [NumDir-1:0]            issue_o,        // one-hot: the decode register taken
    output logic                         issue_valid_o,
    output logic                         issue_dir_o,
    output dec_t                         sel_o,          // the issued request
    output logic [  TagW-1:0]            sel_tag_o,
    output logic                         sel_hit_o,
    // Events: a local request issued with SLVERR (illegal burst; not an AXI5 address-check
    // failure, counted at the MI's port) or DECERR (decode miss)
    output logic                         issue_proto_o,
    output logic                         issue_decerr_o
);

  localparam int unsigned DirW = 0;
  localparam int unsigned DirR = 1;

  logic [NumDir-1:0] path_ready;
  logic [NumDir-1:0] resv_ok;
  logic [NumDir-1:0] can_issue;
  logic              aw_resv_ok;  // a B entry
  logic              ar_resv_ok;  // R beats and a read token
  logic              tok_ok;  // a read token

  ori_ni_mi_resv #(
      .Cfg(Cfg)
  ) u_resv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ar_len_i     (dec_i[DirR].ax.len),
      .aw_ok_o      (aw_resv_ok),
      .ar_ok_o      (ar_resv_ok),
      .tok_ok_o     (tok_ok),
      .issue_i      (issue_valid_o),
      .issue_read_i (issue_dir_o == 1'(DirR)),
      .issue_net_i  (!sel_o.local_rsp),
      .issue_len_i  (sel_o.ax.len),
      .local_ok_o   (local_ok_o),
      .local_beat_i (local_beat_i),
      .b_done_i     (b_done_i),
      .r_done_i     (r_done_i),
      .r_last_done_i(r_last_done_i),
      .idle_o       (resv_idle_o)
  );

  always_comb begin : lookup_input
    for (int unsigned d = 0; d < NumDir; d++) begin
      lk_id_o[d]    = dec_i[d].ax.id;
      lk_dest_o[d]  = dec_i[d].dest;
      lk_local_o[d] = dec_i[d].local_rsp;
    end
  end

  // Every AW reserves a B entry; a network AR its beats and a read token, a local AR a token.
  always_comb begin : issue_check
    path_ready[DirW] = ord_ready_i && (dec_i[DirW].local_rsp || req_ready_i);
    path_ready[DirR] = dec_i[DirR].local_rsp ? lar_ready_i : req_ready_i;
    resv_ok[DirW]    = aw_resv_ok;
    resv_ok[DirR]    = dec_i[DirR].local_rsp ? tok_ok : ar_resv_ok;
    for (int unsigned d = 0; d < NumDir; d++) begin
      can_issue[d] = dec_valid_i[d] && slot_avail_i && !lk_conflict_i[d] && path_ready[d] &&
          resv_ok[d];
    end
  end

  ori_rr_arb #(
      .NumReq   (NumDir),
      .NumLevels(1)
  ) u_issue_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (can_issue),
      .prio_i     ('0),
      .update_i   (issue_valid_o),
      .gnt_o      (issue_o),
      .gnt_idx_o  (issue_dir_o),
      .gnt_valid_o(issue_valid_o)
  );

  assign sel_o = dec_i[issue_dir_o];
  assign sel_tag_o = lk_tag_i[issue_dir_o];
  assign sel_hit_o = lk_hit_i[issue_dir_o];
  // A request that failed its AXI5 address check is SLVERR too but counted as addr_chk.
  assign issue_proto_o = issue_valid_o && sel_o.local_rsp && !sel_o.chk_err &&
      (sel_o.resp == ori_pkg::AxiRespSlverr);
  assign issue_decerr_o = issue_valid_o && sel_o.local_rsp &&
      (sel_o.resp == ori_pkg::AxiRespDecerr);

  `ORI_ASSERT(IssueNoConflict, issue_valid_o |-> !lk_conflict_i[issue_dir_o], clk_i, rst_ni)
  `ORI_ASSERT(IssueReserved, issue_valid_o |-> resv_ok[issue_dir_o], clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(IssueOneHot, issue_o, clk_i, rst_ni)

endmodule
