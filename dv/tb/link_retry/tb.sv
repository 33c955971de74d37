// tb: link-pair bench top (link document, "Module ports": a bench of one pair). One
// ori_link_sender and one ori_link_receiver of configuration CfgIdx with link_retry = 1
// (ori_lr_cfg_pkg), receiver depth Cfg.vc_depth, sender lookahead Lookahead (2 as at a router
// output, 1 as at the NI injection port), joined by a wire model that XORs the bench's flip
// masks onto both codewords and the flit. hdr_bad_i comes from the bench's own SECDED check
// of the arriving header codeword (columns of ori_tb_flit_pkg) and the VC compare, hdr_poison_i
// from the poison bit of the corrected header (link document, "Errors that enter the link");
// disc_i is
// acc_o for the arriving flit's VC where the bench selects a discard. The bench classes
// (ori_lr_tb_pkg) drive and check through ori_lr_if. Checks here: credits conserved (the
// sender's credit counter plus the flits in the bench's receiver buffer equal the depth in
// every VC whenever the link has settled), the formal properties of both modules in their
// concurrent form (ori_link_sender_sva_chk, ori_link_receiver_sva_chk of dv/formal), and a
// watchdog of MaxCycles. +test=NAME picks the test class.
`include "ori_typedef.svh"
`include "ori_lr_tx_credits.svh"

module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned Lookahead = 2,
    parameter int unsigned MaxCycles = 400000
);
  import ori_tb_flit_pkg::*;
  import ori_lr_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_lr_cfg_pkg::lr_cfg(CfgIdx);
  localparam int unsigned Depth = Cfg.vc_depth;

  `ORI_TYPEDEF_NOC(tb, Cfg)

  localparam int unsigned FlitW = $bits(tb_flit_t);
  localparam int unsigned FwdW = $bits(tb_link_fwd_t);
  localparam int unsigned CtrlW = FwdW - FlitW;
  localparam int unsigned BwdW = $bits(tb_link_bwd_t) - ori_pkg::num_vc(Cfg);
  localparam int unsigned HdrW = $bits(tb_hdr_t);
  localparam int unsigned HdrCwW = HdrW + ori_pkg::hdr_chk_w(Cfg);
  localparam int unsigned PlCwW = FlitW - HdrCwW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_lr_if lr (.clk_i(clk));

  tb_link_fwd_t tx_fwd;
  tb_link_fwd_t wire_fwd;
  tb_link_bwd_t rx_bwd;
  tb_link_bwd_t wire_bwd;
  logic         acc;
  logic         hdr_bad;
  logic         hdr_poison;

  // ------------------------------------------------------------------------------------------
  // Design: the pair
  // ------------------------------------------------------------------------------------------
  ori_link_sender #(
      .Cfg       (Cfg),
      .Depth     (Depth),
      .Lookahead (Lookahead),
      .flit_t    (tb_flit_t),
      .link_fwd_t(tb_link_fwd_t),
      .link_bwd_t(tb_link_bwd_t)
  ) u_tx (
      .clk_i          (clk),
      .rst_ni         (lr.rst_n),
      .consume_i      (lr.consume),
      .credit_avail_o (lr.credit_avail),
      .nxt_valid_i    (lr.nxt_valid),
      .nxt_flit_i     (tb_flit_t'(lr.nxt_flit[FlitW-1:0])),
      .flit_flip_i    (tb_flit_t'(lr.flit_flip[FlitW-1:0])),
      .enter_valid_o  (lr.enter_valid),
      .link_inj_i     (lr.tx_inj),
      .link_inj_fire_o(lr.tx_fire),
      .out_fwd_o      (tx_fwd),
      .out_bwd_i      (wire_bwd),
      .evt_o          (lr.tx_evt),
      .perf_o         (lr.tx_perf),
      .busy_o         (lr.tx_busy)
  );

  ori_link_receiver #(
      .Cfg       (Cfg),
      .Depth     (Depth),
      .flit_t    (tb_flit_t),
      .link_fwd_t(tb_link_fwd_t),
      .link_bwd_t(tb_link_bwd_t)
  ) u_rx (
      .clk_i          (clk),
      .rst_ni         (lr.rst_n),
      .in_fwd_i       (wire_fwd),
      .hdr_bad_i      (hdr_bad),
      .hdr_poison_i   (hdr_poison),
      .acc_o          (acc),
      .leave_i        (lr.leave),
      .disc_i         (lr.disc),
      .in_bwd_o       (rx_bwd),
      .link_inj_i     (lr.rx_inj),
      .link_inj_fire_o(lr.rx_fire),
      .evt_o          (lr.rx_evt),
      .busy_o         (lr.rx_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Wire model: the bench's flips on both directions
  // ------------------------------------------------------------------------------------------
  always_comb begin : wire_model
    wire_fwd                       = tx_fwd;
    wire_fwd.flit                  = tx_fwd.flit ^ tb_flit_t'(lr.flit_mask[FlitW-1:0]);
    {wire_fwd.lnk, wire_fwd.valid} = {tx_fwd.lnk, tx_fwd.valid} ^ lr.ctrl_mask[CtrlW-1:0];
    wire_bwd                       = rx_bwd;
    wire_bwd.lnk                   = rx_bwd.lnk ^ lr.bwd_mask[BwdW-1:0];
  end

  assign lr.tx_ctrl    = 32'({tx_fwd.lnk, tx_fwd.valid});
  assign lr.tx_flit    = flit_vec_t'(tx_fwd.flit);
  assign lr.wire_ctrl  = 32'({wire_fwd.lnk, wire_fwd.valid});
  assign lr.wire_valid = wire_fwd.valid;
  assign lr.wire_flit  = flit_vec_t'(wire_fwd.flit);
  assign lr.rx_bwd     = 32'(rx_bwd.lnk);
  assign lr.acc        = acc;
  assign lr.hdr_bad    = hdr_bad;

  // The arrival state machine's discard of an accepted flit, where the bench selects it.
  for (genvar v = 0; v < NumVc; v++) begin : g_disc
    assign lr.disc[v] = acc && wire_fwd.valid[v] && lr.disc_sel[v];
  end

  // ------------------------------------------------------------------------------------------
  // Header check of the arriving flit (flit document, "SECDED code"): uncorrectable, or the
  // corrected VC field differs from the valid's VC; and the corrected header's poison bit
  // (header {head, tail, poison, vc, dst, src}: poison above the VC field). Columns from
  // ori_tb_flit_pkg.
  // ------------------------------------------------------------------------------------------
  logic [MaxChkW-1:0] hcol[HdrCwW];
  initial begin
    for (int unsigned b = 0; b < HdrCwW; b++) hcol[b] = MaxChkW'(secded_col(HdrW, b));
  end

  always_comb begin : hdr_check
    logic [ HdrCwW-1:0] cw;
    logic [MaxChkW-1:0] syn;
    logic               single;
    logic [        1:0] vc_idx;
    cw     = HdrCwW'(wire_fwd.flit >> PlCwW);
    syn    = '0;
    single = 1'b0;
    vc_idx = '0;
    for (int unsigned b = 0; b < HdrCwW; b++) if (cw[b]) syn ^= hcol[b];
    for (int unsigned b = 0; b < HdrCwW; b++) begin
      if (syn != '0 && syn == hcol[b]) begin
        cw[b]  = ~cw[b];
        single = 1'b1;
      end
    end
    for (int unsigned v = 0; v < NumVc; v++) if (wire_fwd.valid[v]) vc_idx = 2'(v);
    hdr_bad    = (syn != '0 && !single) || (cw[2*NodeW+:2] != vc_idx);
    hdr_poison = cw[2*NodeW+2];
  end

  // ------------------------------------------------------------------------------------------
  // Credits conserved: whenever the link has settled (the bench's settled flag: no flit
  // granted and not yet accepted, no credit due, no wire flip for the last cycles of a credit
  // loop), the sender's credit counter of each VC plus the flits in the bench's receiver
  // buffer equal the depth.
  // ------------------------------------------------------------------------------------------
  for (genvar v = 0; v < NumVc; v++) begin : g_cons
    CreditsConserved :
    assert property (@(posedge clk) disable iff (lr.rst_n !== 1'b1) lr.settled |-> (int'(
    `ORI_LR_TX_CREDITS(u_tx, v)
    ) + int'(lr.occupancy[v]) == Depth))
    else
      $error(
          "cycle %0d VC %0d: sender credits %0d + buffer %0d != depth %0d",
          lr.cycle,
          v,
          `ORI_LR_TX_CREDITS(u_tx, v),
          lr.occupancy[v],
          Depth
      );
  end

  // ------------------------------------------------------------------------------------------
  // The formal properties of both modules in their concurrent form (dv/formal): they run in
  // every test of this bench; their environment rules are assertions on this bench.
  // ------------------------------------------------------------------------------------------
  logic [3:0][FlitW-1:0] rb_flit;
  logic [3:0][NumVc-1:0] rb_vc;
  logic [3:0][      1:0] rb_pre;
  for (genvar e = 0; e < 4; e++) begin : g_rb
    assign rb_flit[e] = u_tx.rb_q[e].flit;
    assign rb_vc[e]   = u_tx.rb_q[e].vc;
    assign rb_pre[e]  = u_tx.rb_q[e].pre;
  end

  ori_link_sender_sva_chk #(
      .NumVc    (NumVc),
      .SeqW     (3),
      .CredW    (ori_lr_cfg_pkg::lr_cred_w(Cfg)),
      .Depth    (Depth),
      .Lookahead(Lookahead),
      .FlitW    (FlitW),
      .HdrK     (HdrW),
      .PlK      (Cfg.flit_data_w),
      .CtrlW    (CtrlW),
      .BwdW     (BwdW)
  ) u_tx_chk (
      .clk_i         (clk),
      .rst_ni        (lr.rst_n),
      .consume_i     (lr.consume),
      .credit_avail_i(lr.credit_avail),
      .nxt_valid_i   (lr.nxt_valid),
      .nxt_flit_i    (lr.nxt_flit[FlitW-1:0]),
      .offer_pre_i   (u_tx.nxt_pre),
      .flit_flip_i   (lr.flit_flip[FlitW-1:0]),
      .enter_valid_i (lr.enter_valid),
      .fwd_arm_i     (lr.tx_inj.fwd_arm),
      .fwd_mask_i    (lr.tx_inj.fwd_mask[CtrlW-1:0]),
      .fire_i        (lr.tx_fire),
      .fwd_ctrl_i    ({tx_fwd.lnk, tx_fwd.valid}),
      .fwd_flit_i    (tx_fwd.flit),
      .bwd_i         (wire_bwd.lnk),
      .evt_i         (lr.tx_evt),
      .perf_i        (lr.tx_perf),
      .ack_i         (u_tx.ack_q),
      .snd_i         (u_tx.snd_q),
      .hi_i          (u_tx.hi_q),
      .wr_i          (u_tx.wr_q),
      .sgen_i        (u_tx.sgen_q),
      .count_i       (u_tx.count_q),
      .cum_i         (u_tx.cum_q),
      .rcnt_i        (u_tx.rcnt_q),
      .bcnt_i        (u_tx.bcnt_q),
      .rb_flit_i     (rb_flit),
      .rb_vc_i       (rb_vc),
      .rb_pre_i      (rb_pre)
  );

  int unsigned chk_accepted;
  int unsigned chk_nacks;
  int unsigned chk_marked;
  ori_link_receiver_sva_chk #(
      .NumVc(NumVc),
      .SeqW (3),
      .CredW(ori_lr_cfg_pkg::lr_cred_w(Cfg)),
      .PlK  (Cfg.flit_data_w),
      .FlitW(FlitW),
      .CtrlW(CtrlW),
      .BwdW (BwdW)
  ) u_rx_chk (
      .clk_i       (clk),
      .rst_ni      (lr.rst_n),
      .fwd_ctrl_i  ({wire_fwd.lnk, wire_fwd.valid}),
      .fwd_flit_i  (wire_fwd.flit),
      .hdr_bad_i   (hdr_bad),
      .hdr_poison_i(hdr_poison),
      .acc_i       (acc),
      .leave_i     (lr.leave),
      .disc_i      (lr.disc),
      .bwd_i       (rx_bwd.lnk),
      .bwd_arm_i   (lr.rx_inj.bwd_arm),
      .bwd_fire_i  (lr.rx_fire),
      .evt_i       (lr.rx_evt),
      .accepted_o  (chk_accepted),
      .nacks_o     (chk_nacks),
      .marked_o    (chk_marked)
  );

  initial begin
    ori_lr_env env;
    string     test;
    // Reset from time 0: the first clock edge, at 1 ns, finds the pair in reset whatever its
    // random initial state.
    lr.rst_n = 1'b0;
    #1;
    if (!$value$plusargs("test=%s", test)) test = "soak";
    env = new(CfgIdx, Depth, ori_lr_cfg_pkg::lr_cred_w(Cfg), Lookahead, lr);
    if (FlitW != tb_cfg(CfgIdx).flit_w) begin
      $error("flit type %0d bits, flit document gives %0d", FlitW, tb_cfg(CfgIdx).flit_w);
    end
    if (CtrlW != env.fwd_w || BwdW != env.bwd_w) begin
      $error("link words %0d and %0d bits, link document gives %0d and %0d", CtrlW, BwdW,
             env.fwd_w, env.bwd_w);
    end
    ori_lr_run_test(env, test);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(MaxCycles * 2ns);

endmodule
