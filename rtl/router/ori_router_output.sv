// ori_router_output: one output port of the router.
// Stage 1 (end): the used switch grant of this port is registered as a one-hot select over
// the input ports (sel_q) and the one-hot output VC (vc_q); the flit itself waits in the
// granted input port's stage-1 register.
// Stage 2: the crossbar (ori_onehot_mux) selects the checked stage-1 flit of the selected
// input port into the output link register (ori_link_tx: flit and one-hot valid are flop
// outputs on out_fwd_o).
// Credits: one ori_credit_counter per VC, reset to the receiver's buffer depth (Cfg.ni_depth on
// the Local port, Cfg.vc_depth elsewhere), decremented by a used switch grant in stage 1 and
// incremented by a credit on out_bwd_i, which is usable in the cycle it arrives
// (credit_avail_o is combinational from out_bwd_i).
// Error injection (reliability document, "Error injection"): while inj_i.arm, a flit of VC
// inj_i.vc has the masked bits of its header and payload codewords flipped (mask bits beyond
// the codeword widths are ignored) and inj_fire_o is set in that cycle, combinationally from
// registers (vc_q or the sender's choice, and inj_i), for the log node to clear arm. Site 0
// (inj_i.pre clear): the flit entering the link register; site 1 (pre set, link layer only):
// the crossbar output offered to the sender, before the replay buffer and its detector.
// fwd_o (= |vc_q, a register decode): a flit enters the link register at the end of the cycle.
// Link layer (Cfg.link_retry, link document, "Sender"): ori_link_sender (Lookahead 2) holds the
// credit counters, replay buffer and link register; credit_avail_o adds replay-buffer room and
// the site-0 injection applies to the flit entering the link register, new or replayed;
// link_wake_o (the sender's wake_o) joins the router's clock-gate arrival term.
`include "ori_assert.svh"

module ori_router_output #(
    parameter  ori_pkg::cfg_t  Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  ori_pkg::port_e OutPort    = ori_pkg::PortLocal,
    parameter  type            flit_t     = logic,
    parameter  type            link_fwd_t = logic,
    parameter  type            link_bwd_t = logic,
    localparam int unsigned    NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned    NumVc      = ori_pkg::num_vc(Cfg)
) (
    // Clock and reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Switch allocation of this output port (stage 1)
    input  logic                [NumPorts-1:0] sel_i,            // used grant, one-hot0 over inputs
    input  logic                [   NumVc-1:0] consume_i,        // output VC of the grant
    output logic                [   NumVc-1:0] credit_avail_o,   // a credit for each output VC
    // Checked stage-1 flits of all input ports (stage 2)
    input  flit_t               [NumPorts-1:0] st2_flit_i,
    // Output link
    output link_fwd_t                          out_fwd_o,
    input  link_bwd_t                          out_bwd_i,
    // Error injection on the output link register
    input  ori_pkg::inj_t                      inj_i,
    output logic                               inj_fire_o,
    // Link layer: sender events and counters, injection on the control word
    output ori_pkg::link_evt_t                 link_tx_evt_o,
    output ori_pkg::link_perf_t                link_perf_o,
    input  ori_pkg::link_inj_t                 link_inj_i,
    output logic                               link_inj_fire_o,
    output logic                               link_busy_o,
    output logic                               link_wake_o,      // backward word changed
    // Stage 2 holds a flit: it enters the link register at the end of this cycle
    output logic                               fwd_o
);

  localparam int unsigned Depth = (OutPort == ori_pkg::PortLocal) ? Cfg.ni_depth : Cfg.vc_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned HdrCwW = ori_pkg::hdr_chk_w(Cfg) + ori_pkg::hdr_w(Cfg);
  localparam int unsigned PlCwW = ori_pkg::pl_chk_w(Cfg) + Cfg.flit_data_w;

  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::link_fwd_w(Cfg))
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT_INIT(HdrMaskFits, HdrCwW <= ori_pkg::InjHdrMaskW)
  `ORI_ASSERT_INIT(PlMaskFits, PlCwW <= ori_pkg::InjPlMaskW)
  `ORI_ASSERT_INIT(InjVcFits, NumVc <= (1 << $bits(inj_i.vc)))

  // ------------------------------------------------------------------------------------------
  // Crossbar select register (end of stage 1)
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] sel_q;
  logic [   NumVc-1:0] vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sel_reg
    if (!rst_ni) begin
      sel_q <= '0;
      vc_q  <= '0;
    end else begin
      sel_q <= sel_i;
      vc_q  <= consume_i;
    end
  end

  // A flit leaves on this port: the flit event of the performance counters (a register).
  assign fwd_o = |vc_q;

  // ------------------------------------------------------------------------------------------
  // Crossbar and output link register (stage 2)
  // ------------------------------------------------------------------------------------------
  flit_t xbar_flit;

  ori_onehot_mux #(
      .NumIn (NumPorts),
      .data_t(flit_t)
  ) u_crossbar (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (sel_q),
      .data_i(st2_flit_i),
      .data_o(xbar_flit)
  );

  // Error injection: the armed VC's flit at the chosen site this cycle. enter_vc is the
  // one-hot VC of the flit entering the link register (vc_q, or with the link layer the
  // sender's choice); vc_q is the VC of the flit offered to the sender (site 1). Without the
  // link layer both sites are the link register. The enable is from registers only.
  logic  [NumVc-1:0] inj_vc_sel;
  logic  [NumVc-1:0] enter_vc;
  logic  [NumVc-1:0] site_vc;
  logic              site_pre;
  flit_t             inj_flip;

  assign site_pre = Cfg.link_retry && inj_i.pre;
  assign site_vc  = site_pre ? vc_q : enter_vc;

  always_comb begin : inj_select
    for (int unsigned v = 0; v < NumVc; v++) begin
      inj_vc_sel[v] = (inj_i.vc == $bits(inj_i.vc)'(v));
    end
    inj_fire_o = inj_i.arm && ((site_vc & inj_vc_sel) != '0);
  end

  always_comb begin : inj_mask
    inj_flip = '0;
    if (inj_fire_o) begin
      {inj_flip.hdr_chk, inj_flip.hdr}    = inj_i.hdr_mask[HdrCwW-1:0];
      {inj_flip.pl_chk, inj_flip.payload} = inj_i.pl_mask[PlCwW-1:0];
    end
  end

  // Mask bits beyond the configuration's codeword widths are ignored.
  if (HdrCwW < ori_pkg::InjHdrMaskW) begin : g_unused_hdr_mask
    logic unused_hdr_mask;
    assign unused_hdr_mask = ^inj_i.hdr_mask[ori_pkg::InjHdrMaskW-1:HdrCwW];
  end
  if (PlCwW < ori_pkg::InjPlMaskW) begin : g_unused_pl_mask
    logic unused_pl_mask;
    assign unused_pl_mask = ^inj_i.pl_mask[ori_pkg::InjPlMaskW-1:PlCwW];
  end

  // ------------------------------------------------------------------------------------------
  // Credits and output link register
  // ------------------------------------------------------------------------------------------
  if (Cfg.link_retry) begin : g_lnk
    // Site 1 flips the flit as offered (the replay buffer keeps it flipped), site 0 the flit
    // entering the link register (the replay buffer keeps it as offered).
    flit_t nxt_flit;
    flit_t reg_flip;

    assign nxt_flit = site_pre ? (xbar_flit ^ inj_flip) : xbar_flit;
    assign reg_flip = site_pre ? flit_t'('0) : inj_flip;

    ori_link_sender #(
        .Cfg       (Cfg),
        .Depth     (Depth),
        .Lookahead (2),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_link_sender (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .consume_i      (consume_i),
        .credit_avail_o (credit_avail_o),
        .nxt_valid_i    (vc_q),
        .nxt_flit_i     (nxt_flit),
        .flit_flip_i    (reg_flip),
        .enter_valid_o  (enter_vc),
        .link_inj_i     (link_inj_i),
        .link_inj_fire_o(link_inj_fire_o),
        .out_fwd_o      (out_fwd_o),
        .out_bwd_i      (out_bwd_i),
        .evt_o          (link_tx_evt_o),
        .perf_o         (link_perf_o),
        .busy_o         (link_busy_o),
        .wake_o         (link_wake_o)
    );
  end else begin : g_no_lnk
    logic [NumVc-1:0]             credit_ret;
    logic [NumVc-1:0]             credit_full;
    logic [NumVc-1:0][CountW-1:0] credit_count;

    assign credit_ret = out_bwd_i.credit;

    for (genvar v = 0; v < NumVc; v++) begin : g_credit
      ori_credit_counter #(
          .Depth(Depth)
      ) u_credit (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .consume_i(consume_i[v]),
          .return_i (credit_ret[v]),
          .avail_o  (credit_avail_o[v]),
          .full_o   (credit_full[v]),
          .count_o  (credit_count[v])
      );

      `ORI_ASSERT(CreditInRange, credit_count[v] <= CountW'(Depth), clk_i, rst_ni)
      `ORI_ASSERT(ReturnOnlyOwed, credit_ret[v] |-> !credit_full[v], clk_i, rst_ni)
    end

    // The flit register loads when a VC bit is set, which is exactly when sel_q is nonzero
    // (both register the same used grant).
    link_fwd_t link_d;

    always_comb begin : link_next
      link_d       = '0;
      link_d.flit  = xbar_flit ^ inj_flip;
      link_d.valid = vc_q;
    end

    ori_link_tx #(
        .link_fwd_t(link_fwd_t)
    ) u_link_tx (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .fwd_i (link_d),
        .fwd_o (out_fwd_o)
    );

    assign enter_vc        = vc_q;
    assign link_tx_evt_o   = '0;
    assign link_perf_o     = '0;
    assign link_inj_fire_o = 1'b0;
    assign link_busy_o     = 1'b0;
    assign link_wake_o     = 1'b0;

    logic unused_lnk;
    assign unused_lnk = (^link_inj_i) ^ (^out_bwd_i.lnk);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(SelOnehot, sel_i, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(ConsumeOnehot, consume_i, clk_i, rst_ni)
  `ORI_ASSERT(SelWithVc, (|sel_i) == (|consume_i), clk_i, rst_ni)
  `ORI_ASSERT(SelQWithVcQ, (|sel_q) == (|vc_q), clk_i, rst_ni)
  `ORI_ASSERT(FireWithFlit, inj_fire_o |-> (site_vc != '0), clk_i, rst_ni)
  // Site 1 fires only for a new flit offered to the sender, never for a replay.
  `ORI_ASSERT(PreFireNewFlit, (inj_fire_o && site_pre) |-> (vc_q != '0), clk_i, rst_ni)
  for (genvar v = 0; v < NumVc; v++) begin : g_credit_assert
    // A stage-1 register is loaded only with a credit of its output VC.
    `ORI_ASSERT(ConsumeWithCredit, consume_i[v] |-> credit_avail_o[v], clk_i, rst_ni)
  end

endmodule
