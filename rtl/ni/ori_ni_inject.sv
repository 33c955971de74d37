// ori_ni_inject: injection side of the NI flit port. One class queue of two entries per message
// class (injected on the class's sub-VC 0, VC = class * vc_per_class); each cycle a round-robin
// among the classes whose front flit has a credit for its VC picks one flit, builds its header
// {head, tail, poison, vc = class, dst, src = node_i}, SECDED-encodes header and payload and
// writes the link register out_fwd_o; poison is the packer's (a beat flit that an AXI5
// interface poisons at the ingress, else 0).
// Latency: a flit accepted in cycle t (inj_valid_i && inj_ready_o) is on out_fwd_o in cycle
// t+2 at the earliest. The class queue is a register stage without bypass: the packer's logic
// ends at the queue, and arbitration, select and encode start from its registers in t+1.
// Handshakes: inj_ready_o[c] is the class queue's not-full flag (a register decode); a class's
// flits leave in the order accepted, each packet as consecutive flits head ... tail (asserted).
// Credits: one ori_credit_counter per VC, reset to Cfg.vc_depth (the router's input buffer); a
// credit on out_bwd_i is usable in the cycle it arrives.
// Error injection (reliability document): while inj_i.arm, a flit of VC inj_i.vc has the
// masked codeword bits flipped after encoding: site 0 (inj_i.pre clear) as it enters the link
// register, site 1 (pre set, link layer only) as the granted flit is offered to the sender,
// before its replay buffer; inj_fire_o is set in that cycle (combinational from the grant or
// the sender's choice). Mask bits beyond the codewords are ignored; valid and credits are never
// touched. Site 1 marks (link document, "Errors that enter the link"): the encoder output is a
// codeword, so the flipped flit's syndrome is the mask's; the marks come from a decode of the
// masks (registers), off the grant and encode path.
// idle_o: class queues empty, link register empty, no inj_valid_i and no credit arriving (for
// the NI clock gate: no register of this side changes at the next edge).
// Link layer (Cfg.link_retry, link document): ori_link_sender (Lookahead 1) holds the credit
// counters, replay buffer and link register; busy joins idle_o, wake is lnk_wake_o.
`include "ori_assert.svh"

module ori_ni_inject #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Router index of this position (strap)
    input  logic                [ori_pkg::MaxNodeW-1:0] node_i,
    // Injection from the packer, indexed by ori_pkg::msg_class_e
    input  logic                [       NumClasses-1:0] inj_valid_i,
    output logic                [       NumClasses-1:0] inj_ready_o,
    input  ni_flit_t            [       NumClasses-1:0] inj_flit_i,       // node = destination
    // Link to the router's Local input
    output link_fwd_t                                   out_fwd_o,
    input  link_bwd_t                                   out_bwd_i,
    // Error injection on the link register
    input  ori_pkg::inj_t                               inj_i,
    output logic                                        inj_fire_o,
    // Link layer: sender events and counters, injection on the control word
    output ori_pkg::link_evt_t                          link_tx_evt_o,
    output ori_pkg::link_perf_t                         link_perf_o,
    input  ori_pkg::link_inj_t                          link_inj_i,
    output logic                                        link_inj_fire_o,
    // Nothing queued, nothing in the link register, nothing offered or arriving this cycle
    output logic                                        idle_o,
    // Link layer: the backward word on the link changed (NI clock-gate arrival term)
    output logic                                        lnk_wake_o
);

  localparam int unsigned NumVc = ori_pkg::num_vc(Cfg);
  localparam int unsigned VcW = ori_pkg::vc_id_w(Cfg);
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned HdrW = ori_pkg::hdr_w(Cfg);
  localparam int unsigned HdrCwW = ori_pkg::hdr_chk_w(Cfg) + HdrW;
  localparam int unsigned DataW = Cfg.flit_data_w;
  localparam int unsigned PlCwW = ori_pkg::pl_chk_w(Cfg) + DataW;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);
  localparam int unsigned CreditW = $clog2(Cfg.vc_depth + 1);
  localparam int unsigned ArbIdxW = $clog2(NumClasses > 1 ? NumClasses : 2);

  `ORI_ASSERT_INIT(VcPerClassLegal, NumVc == NumClasses * Cfg.vc_per_class)
  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + DataW)
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT_INIT(VcIdxFits, ArbIdxW <= VcW)
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(HdrMaskFits, HdrCwW <= ori_pkg::InjHdrMaskW)
  `ORI_ASSERT_INIT(PlMaskFits, PlCwW <= ori_pkg::InjPlMaskW)
  `ORI_ASSERT_INIT(InjVcFits, NumVc <= (1 << $bits(inj_i.vc)))

  // ------------------------------------------------------------------------------------------
  // Class queues, no bypass: every accepted flit is written, and the front of class c is its
  // queue head. This keeps the packer's combinational logic out of the arbitration and
  // encode path (one cycle more at injection).
  // ------------------------------------------------------------------------------------------
  logic     [NumClasses-1:0] queue_wr;
  logic     [NumClasses-1:0] front_valid;
  ni_flit_t [NumClasses-1:0] front_flit;
  logic     [NumClasses-1:0] gnt;

  for (genvar c = 0; c < NumClasses; c++) begin : g_queue
    logic [QueueLevelW-1:0] queue_level;

    ori_fifo #(
        .Depth (QueueDepth),
        .data_t(ni_flit_t)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(queue_wr[c]),
        .wr_ready_o(inj_ready_o[c]),
        .wr_data_i (inj_flit_i[c]),
        .rd_valid_o(front_valid[c]),
        .rd_ready_i(gnt[c]),
        .rd_data_o (front_flit[c]),
        .level_o   (queue_level)
    );

    logic unused_queue_level;
    assign unused_queue_level = ^queue_level;
  end

  assign queue_wr = inj_valid_i & inj_ready_o;

  // ------------------------------------------------------------------------------------------
  // Credits and class arbitration
  // ------------------------------------------------------------------------------------------
  logic [     NumVc-1:0] credit_avail;
  logic [NumClasses-1:0] class_avail;  // credit of the class's injection VC
  logic [NumClasses-1:0] arb_req;
  logic [   ArbIdxW-1:0] gnt_idx;
  logic                  gnt_valid;
  logic [     NumVc-1:0] gnt_vc;  // the grant as a physical VC

  // Class c injects on its sub-VC 0, physical VC c * vc_per_class (flit document, "Message
  // classes and physical VCs"); the other sub-VC's credits are never consumed.
  always_comb begin : injection_vc
    gnt_vc = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      gnt_vc[ori_pkg::vc_of(Cfg, c, 0)] = gnt[c];
      class_avail[c]                    = credit_avail[ori_pkg::vc_of(Cfg, c, 0)];
    end
  end

  if (Cfg.vc_per_class > 1) begin : g_unused_sub_credit
    logic unused_sub_credit;
    assign unused_sub_credit = ^credit_avail;
  end

  // Without the link layer: one counter per VC, a returned credit usable on arrival. With it
  // the sender's counters (below) drive credit_avail.
  if (!Cfg.link_retry) begin : g_credit_plain
    for (genvar v = 0; v < NumVc; v++) begin : g_credit
      logic               credit_full;
      logic [CreditW-1:0] credit_count;

      ori_credit_counter #(
          .Depth(Cfg.vc_depth)
      ) u_credit (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .consume_i(gnt_vc[v]),
          .return_i (out_bwd_i.credit[v]),
          .avail_o  (credit_avail[v]),
          .full_o   (credit_full),
          .count_o  (credit_count)
      );

      logic unused_credit;
      assign unused_credit = credit_full ^ (^credit_count);
    end
  end

  assign arb_req = front_valid & class_avail;

  ori_rr_arb #(
      .NumReq   (NumClasses),
      .NumLevels(1)
  ) u_class_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .prio_i     ('0),
      .update_i   (gnt_valid),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // ------------------------------------------------------------------------------------------
  // Header build and encode of the granted flit (one-hot select, then the encoders)
  // ------------------------------------------------------------------------------------------
  ni_flit_t              sel_flit;
  hdr_t                  sel_hdr;
  logic     [HdrCwW-1:0] hdr_cw;
  logic     [ PlCwW-1:0] pl_cw;

  ori_onehot_mux #(
      .NumIn (NumClasses),
      .data_t(ni_flit_t)
  ) u_grant_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (gnt),
      .data_i(front_flit),
      .data_o(sel_flit)
  );

  always_comb begin : header_build
    sel_hdr        = '0;
    sel_hdr.head   = sel_flit.head;
    sel_hdr.tail   = sel_flit.tail;
    sel_hdr.poison = sel_flit.poison;
    sel_hdr.vc     = VcW'(gnt_idx);
    sel_hdr.dst    = sel_flit.node;
    sel_hdr.src    = NodeW'(node_i);
  end

  ori_secded_enc #(
      .DataW(HdrW)
  ) u_hdr_enc (
      .data_i(sel_hdr),
      .cw_o  (hdr_cw)
  );

  ori_secded_enc #(
      .DataW(DataW)
  ) u_pl_enc (
      .data_i(sel_flit.payload),
      .cw_o  (pl_cw)
  );

  // ------------------------------------------------------------------------------------------
  // Error injection: the armed VC's granted flit, after encoding.
  // ------------------------------------------------------------------------------------------
  // enter_vc: the VC of the flit entering the link register (the grant, or with the link
  // layer the sender's choice, which may be a replayed flit).
  // Site 1 compares with the grant (the flit offered to the sender); without the link layer
  // both sites are the link register.
  logic  [NumVc-1:0] inj_vc_sel;
  logic  [NumVc-1:0] enter_vc;
  logic  [NumVc-1:0] site_vc;
  logic              site_pre;
  flit_t             inj_flip;
  flit_t             enc_flit;

  assign site_pre = Cfg.link_retry && inj_i.pre;
  assign site_vc  = site_pre ? gnt_vc : enter_vc;

  always_comb begin : inj_select
    for (int unsigned v = 0; v < NumVc; v++) begin
      inj_vc_sel[v] = (inj_i.vc == $bits(inj_i.vc)'(v));
    end
    inj_fire_o = inj_i.arm && ((site_vc & inj_vc_sel) != '0);
  end

  always_comb begin : inj_apply
    inj_flip = '0;
    if (inj_fire_o) begin
      {inj_flip.hdr_chk, inj_flip.hdr}    = inj_i.hdr_mask[HdrCwW-1:0];
      {inj_flip.pl_chk, inj_flip.payload} = inj_i.pl_mask[PlCwW-1:0];
    end
  end

  always_comb begin : enc_flit_build
    enc_flit                            = '0;
    {enc_flit.hdr_chk, enc_flit.hdr}    = hdr_cw;
    {enc_flit.pl_chk, enc_flit.payload} = pl_cw;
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
  // Link register (ori_link_tx): valid is control state (reset), the flit is datapath (loaded
  // with a grant, no reset). With the link layer: ori_link_sender.
  // ------------------------------------------------------------------------------------------
  logic lnk_busy;

  if (Cfg.link_retry) begin : g_lnk
    // Site 1: the flip goes into the flit as offered, and its marks are the decoder flags of
    // the masks (equal to those of the flipped codeword, whose syndrome is the mask's).
    flit_t       nxt_flit;
    flit_t       reg_flip;
    logic  [1:0] nxt_pre;
    flit_t       mask_flit;

    assign nxt_flit = site_pre ? (enc_flit ^ inj_flip) : enc_flit;
    assign reg_flip = site_pre ? flit_t'('0) : inj_flip;

    always_comb begin : mask_build
      mask_flit                             = '0;
      {mask_flit.hdr_chk, mask_flit.hdr}    = inj_i.hdr_mask[HdrCwW-1:0];
      {mask_flit.pl_chk, mask_flit.payload} = inj_i.pl_mask[PlCwW-1:0];
    end

    ori_link_pre_det #(
        .Cfg   (Cfg),
        .flit_t(flit_t)
    ) u_mask_det (
        .flit_i   (mask_flit),
        .valid_i  (site_pre && inj_fire_o),
        .pre_hdr_o(nxt_pre[0]),
        .pre_pl_o (nxt_pre[1])
    );

    ori_link_sender #(
        .Cfg       (Cfg),
        .Depth     (Cfg.vc_depth),
        .Lookahead (1),
        .PreExt    (1'b1),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_link_sender (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .consume_i      (gnt_vc),
        .credit_avail_o (credit_avail),
        .nxt_valid_i    (gnt_vc),
        .nxt_flit_i     (nxt_flit),
        .nxt_pre_i      (nxt_pre),
        .flit_flip_i    (reg_flip),
        .enter_valid_o  (enter_vc),
        .link_inj_i     (link_inj_i),
        .link_inj_fire_o(link_inj_fire_o),
        .out_fwd_o      (out_fwd_o),
        .out_bwd_i      (out_bwd_i),
        .evt_o          (link_tx_evt_o),
        .perf_o         (link_perf_o),
        .busy_o         (lnk_busy),
        .wake_o         (lnk_wake_o)
    );
  end else begin : g_no_lnk
    link_fwd_t link_d;

    always_comb begin : link_next
      link_d       = '0;
      link_d.flit  = enc_flit ^ inj_flip;
      link_d.valid = gnt_vc;
    end

    ori_link_tx #(
        .link_fwd_t(link_fwd_t)
    ) u_link_tx (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .fwd_i (link_d),
        .fwd_o (out_fwd_o)
    );

    assign enter_vc        = gnt_vc;
    assign lnk_busy        = 1'b0;
    assign lnk_wake_o      = 1'b0;
    assign link_tx_evt_o   = '0;
    assign link_perf_o     = '0;
    assign link_inj_fire_o = 1'b0;

    logic unused_lnk;
    assign unused_lnk = (^link_inj_i) ^ (^out_bwd_i.lnk);
  end

  // ------------------------------------------------------------------------------------------
  // Idle: register decodes and the arriving wires only.
  // ------------------------------------------------------------------------------------------
  assign idle_o = (front_valid == '0) && (out_fwd_o.valid == '0) && (inj_valid_i == '0) &&
      (out_bwd_i.credit == '0) && !lnk_busy;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // An idle side grants nothing and stays idle until something is offered or arrives.
  `ORI_ASSERT(IdleNoGrant, idle_o |-> !gnt_valid, clk_i, rst_ni)
  `ORI_ASSERT(IdleStaysEmpty, idle_o |=> ((front_valid == '0) && (out_fwd_o.valid == '0)), clk_i,
              rst_ni)
  `ORI_ASSERT_ONEHOT0(GntOnehot, gnt, clk_i, rst_ni)
  `ORI_ASSERT(GntHasCredit, (gnt & ~class_avail) == '0, clk_i, rst_ni)
  `ORI_ASSERT(GntHasFlit, (gnt & ~front_valid) == '0, clk_i, rst_ni)
  `ORI_ASSERT(GntValidAgrees, gnt_valid == (|gnt), clk_i, rst_ni)
  `ORI_ASSERT(FireWithFlit, inj_fire_o |-> (site_vc != '0), clk_i, rst_ni)
  `ORI_ASSERT(PreFireGrant, (inj_fire_o && site_pre) |-> gnt_valid, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(InjValidKnown, inj_valid_i, clk_i, rst_ni)
  if (!Cfg.link_retry) begin : g_credit_known
    `ORI_ASSERT_KNOWN(CreditKnown, out_bwd_i.credit, clk_i, rst_ni)
  end
  // Packet contiguity per class: the flits of a class leave as head ... tail, with no flit of
  // another packet of that class in between. in_pkt_q[c] (checks only, removed by synthesis)
  // is set while a packet of class c has left its head but not yet its tail.
`ifndef SYNTHESIS
  logic [NumClasses-1:0] in_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : in_pkt_reg
    if (!rst_ni) begin
      in_pkt_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (gnt[c]) in_pkt_q[c] <= !sel_flit.tail;
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_assert
    `ORI_ASSERT(PacketStartsWithHead, (gnt[c] && !in_pkt_q[c]) |-> sel_flit.head, clk_i, rst_ni)
    `ORI_ASSERT(NoHeadInsidePacket, (gnt[c] && in_pkt_q[c]) |-> !sel_flit.head, clk_i, rst_ni)
  end
`endif

  // Router indices fit NodeW bits (cfg_is_legal); the strap's upper bits are zero.
  if (NodeW < ori_pkg::MaxNodeW) begin : g_node_hi
    logic unused_node_hi;
    assign unused_node_hi = ^node_i[ori_pkg::MaxNodeW-1:NodeW];
  end

endmodule
