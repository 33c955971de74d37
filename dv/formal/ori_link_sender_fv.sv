// ori_link_sender_fv: SymbiYosys harness of ori_link_sender with link_retry = 1 on
// configuration CfgIdx (0 edge, 2 sensor hub of ori_cfg_pkg), the receiver depth of that
// configuration and Lookahead 1 or 2. Free inputs: the grants, the offered flit, the flit and
// control-word injections and the backward word (any word; the checker's assumptions restrict
// grants to credit_avail_o and good backward words to credible credit counts); the offer
// follows the grant by Lookahead - 1 cycles (built here). A reset in the first cycle. The
// properties are those of ori_link_sender_sva_chk in their immediate form, without PreRule:
// the marks of a new flit are checked against the detector unit's verdict, and that verdict
// against the flit document's code by the detector's own proof (link_pre_det.sby). The unit
// has no state and the same inputs here and in the sender, so the two proofs together give
// the marks against the code.
`include "ori_typedef.svh"
`include "ori_fv_prop.svh"

module ori_link_sender_fv #(
    parameter int unsigned CfgIdx    = 2,
    parameter int unsigned Lookahead = 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic               [ 2:0] consume_i,
    input logic               [90:0] nxt_flit_i,
    input logic               [90:0] flit_flip_i,
    input ori_pkg::link_inj_t        inj_i,
    input logic               [19:0] bwd_i
);

  function automatic ori_pkg::cfg_t retry_cfg();
    ori_pkg::cfg_t c;
    c            = ori_cfg_pkg::cfg_by_index(CfgIdx);
    c.link_retry = 1'b1;
    return c;
  endfunction

  localparam ori_pkg::cfg_t Cfg = retry_cfg();
  localparam int unsigned Depth = Cfg.vc_depth;

  `ORI_TYPEDEF_NOC(fv, Cfg)

  localparam int unsigned FlitW = $bits(fv_flit_t);
  localparam int unsigned CtrlW = $bits(fv_link_fwd_t) - FlitW;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic                [2:0] avail;
  logic                [2:0] nxt_valid;
  logic                [2:0] consume_q;
  logic                [2:0] enter;
  logic                      fire;
  fv_link_fwd_t              fwd;
  fv_link_bwd_t              bwd;
  ori_pkg::link_evt_t        evt;
  ori_pkg::link_perf_t       perf;
  logic                      busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin : grant_reg
    if (!rst_ni) consume_q <= '0;
    else consume_q <= consume_i;
  end
  assign nxt_valid = (Lookahead == 1) ? consume_i : consume_q;

  always_comb begin : bwd_word
    bwd     = '0;
    bwd.lnk = bwd_i;
  end

  ori_link_sender #(
      .Cfg       (Cfg),
      .Depth     (Depth),
      .Lookahead (Lookahead),
      .flit_t    (fv_flit_t),
      .link_fwd_t(fv_link_fwd_t),
      .link_bwd_t(fv_link_bwd_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .consume_i      (consume_i),
      .credit_avail_o (avail),
      .nxt_valid_i    (nxt_valid),
      .nxt_flit_i     (fv_flit_t'(nxt_flit_i[FlitW-1:0])),
      .flit_flip_i    (fv_flit_t'(flit_flip_i[FlitW-1:0])),
      .enter_valid_o  (enter),
      .link_inj_i     (inj_i),
      .link_inj_fire_o(fire),
      .out_fwd_o      (fwd),
      .out_bwd_i      (bwd),
      .evt_o          (evt),
      .perf_o         (perf),
      .busy_o         (busy)
  );

`ifdef FORMAL
  `ORI_FV_RESET_FIRST(clk_i, rst_ni)

  logic [3:0][FlitW-1:0] rb_flit;
  logic [3:0][      2:0] rb_vc;
  logic [3:0][      1:0] rb_pre;
  for (genvar e = 0; e < 4; e++) begin : g_rb
    assign rb_flit[e] = u_dut.rb_q[e].flit;
    assign rb_vc[e]   = u_dut.rb_q[e].vc;
    assign rb_pre[e]  = u_dut.rb_q[e].pre;
  end

  // The detector's verdict on the offered flit for the checker: a second instance of the unit
  // on the sender's detector inputs (the same cells, merged with the sender's by the
  // synthesis of the proof), so that the sender's marks are checked against the unit's
  // function and the unit's function against the code once, in link_pre_det.sby.
  logic [1:0] offer_pre;

  ori_link_pre_det #(
      .Cfg   (Cfg),
      .flit_t(fv_flit_t)
  ) u_pre_det (
      .flit_i   (fv_flit_t'(nxt_flit_i[FlitW-1:0])),
      .valid_i  (nxt_valid != '0),
      .pre_hdr_o(offer_pre[0]),
      .pre_pl_o (offer_pre[1])
  );

  ori_link_sender_sva_chk #(
      .NumVc    (3),
      .SeqW     (3),
      .CredW    (3),
      .Depth    (Depth),
      .Lookahead(Lookahead),
      .FlitW    (FlitW),
      .HdrK     (ori_pkg::hdr_w(Cfg)),
      .PlK      (Cfg.flit_data_w),
      .CtrlW    (CtrlW),
      .BwdW     (20),
      .PreRule  (1'b0)
  ) u_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .consume_i     (consume_i),
      .credit_avail_i(avail),
      .nxt_valid_i   (nxt_valid),
      .nxt_flit_i    (nxt_flit_i[FlitW-1:0]),
      .offer_pre_i   (offer_pre),
      .flit_flip_i   (flit_flip_i[FlitW-1:0]),
      .enter_valid_i (enter),
      .fwd_arm_i     (inj_i.fwd_arm),
      .fwd_mask_i    (inj_i.fwd_mask[CtrlW-1:0]),
      .fire_i        (fire),
      .fwd_ctrl_i    ({fwd.lnk, fwd.valid}),
      .fwd_flit_i    (fwd.flit),
      .bwd_i         (bwd_i),
      .evt_i         (evt),
      .perf_i        (perf),
      .ack_i         (u_dut.ack_q),
      .snd_i         (u_dut.snd_q),
      .hi_i          (u_dut.hi_q),
      .wr_i          (u_dut.wr_q),
      .sgen_i        (u_dut.sgen_q),
      .count_i       (u_dut.count_q),
      .cum_i         (u_dut.cum_q),
      .rcnt_i        (u_dut.rcnt_q),
      .bcnt_i        (u_dut.bcnt_q),
      .rb_flit_i     (rb_flit),
      .rb_vc_i       (rb_vc),
      .rb_pre_i      (rb_pre)
  );
`endif

endmodule
