// ori_ni_flit_port: the single boundary between a network interface's packer and unpacker and
// the network, one channel per message class on each side (injection on the class's sub-VC 0,
// ejection from every VC of the class, merged per class a packet at a time).
// Injection (ori_ni_inject): class queues of two entries (a register stage, no bypass),
// round-robin among classes with a credit, SECDED encode, link register out_fwd_o; credits
// from out_bwd_i, usable on arrival.
// Ejection (ori_ni_eject): header check and arrival state machine (ori_link_rx, a head for
// another node discarded as a route error), payload correction or poison, per-VC buffers of
// Cfg.ni_depth entries, credit return register in_bwd_o.
// Latency: accepted on inj_* in cycle t -> out_fwd_o in t+2; arrival on in_fwd_i in cycle t
// -> ej_valid_o in t+1. Handshakes: valid/ready per class on both sides.
// Ejection events hdr_err_o, pl_err_o in the arrival cycle. Error injection (inj_i, inj_fire_o)
// on the injection link register after encoding; inj_i defaults to zero where unconnected.
// perf_o: per class, a flit on the injection link register (inj) and a flit taken by the
// unpacker (ej). idle_o: nothing queued, buffered, in the link register or due back as a credit,
// and nothing offered or arriving, so no register changes at the next edge (NI clock gate).
// Link layer (Cfg.link_retry, link document): sender on the injection side, receiver on the
// ejection side; link_* are zero without it, link_inj_i defaults to zero; perf_o.inj counts
// first sendings only. link_wake_o: a changed link word on either link (link wires compared
// with registers), an arrival term of the NI clock-gate enable.
`include "ori_assert.svh"

module ori_ni_flit_port #(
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
    input  ni_flit_t            [       NumClasses-1:0] inj_flit_i,           // node = destination
    // Ejection to the unpacker
    output logic                [       NumClasses-1:0] ej_valid_o,
    input  logic                [       NumClasses-1:0] ej_ready_i,
    output ni_flit_t            [       NumClasses-1:0] ej_flit_o,            // node = source
    // Link to the router's Local input and from its Local output
    output link_fwd_t                                   out_fwd_o,
    input  link_bwd_t                                   out_bwd_i,
    input  link_fwd_t                                   in_fwd_i,
    output link_bwd_t                                   in_bwd_o,
    // Error events of the ejection port
    output ori_pkg::err_evt_t                           hdr_err_o,
    output ori_pkg::err_evt_t                           pl_err_o,
    // Error injection on the injection link register (reliability specification)
    input  ori_pkg::inj_t                               inj_i = '0,
    output logic                                        inj_fire_o,
    // Performance events (counter node) and idle flag (NI clock gate)
    output ori_pkg::ni_perf_t                           perf_o,
    output logic                                        idle_o,
    output logic                                        link_wake_o,
    // Link layer: receiver events (ejection), sender events and counters (injection),
    // injection (fwd_mask on the injection link, bwd_mask on the ejection backward word)
    output ori_pkg::link_evt_t                          link_rx_evt_o,
    output ori_pkg::link_evt_t                          link_tx_evt_o,
    output ori_pkg::link_perf_t                         link_perf_o,
    input  ori_pkg::link_inj_t                          link_inj_i = '0,
    output logic                                        link_inj_fwd_fire_o,
    output logic                                        link_inj_bwd_fire_o
);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(HdrTypeWidth, $bits(hdr_t) == ori_pkg::hdr_w(Cfg))
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::link_fwd_w(Cfg))
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT(NodeInRange, 32'(node_i) < ori_pkg::num_routers(Cfg), clk_i, rst_ni)

  logic inj_idle;
  logic ej_idle;
  logic ej_lnk_busy;
  logic inj_lnk_wake;
  logic ej_lnk_wake;
  logic ej_bufs_empty;

  ori_ni_inject #(
      .Cfg       (Cfg),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t),
      .ni_flit_t (ni_flit_t)
  ) u_inject (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .inj_valid_i    (inj_valid_i),
      .inj_ready_o    (inj_ready_o),
      .inj_flit_i     (inj_flit_i),
      .out_fwd_o      (out_fwd_o),
      .out_bwd_i      (out_bwd_i),
      .inj_i          (inj_i),
      .inj_fire_o     (inj_fire_o),
      .link_tx_evt_o  (link_tx_evt_o),
      .link_perf_o    (link_perf_o),
      .link_inj_i     (link_inj_i),
      .link_inj_fire_o(link_inj_fwd_fire_o),
      .idle_o         (inj_idle),
      .lnk_wake_o     (inj_lnk_wake)
  );

  ori_ni_eject #(
      .Cfg       (Cfg),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t),
      .ni_flit_t (ni_flit_t)
  ) u_eject (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .ej_valid_o     (ej_valid_o),
      .ej_ready_i     (ej_ready_i),
      .ej_flit_o      (ej_flit_o),
      .in_fwd_i       (in_fwd_i),
      .in_bwd_o       (in_bwd_o),
      .hdr_err_o      (hdr_err_o),
      .pl_err_o       (pl_err_o),
      .link_rx_evt_o  (link_rx_evt_o),
      .link_inj_i     (link_inj_i),
      .link_inj_fire_o(link_inj_bwd_fire_o),
      .lnk_busy_o     (ej_lnk_busy),
      .lnk_wake_o     (ej_lnk_wake),
      .bufs_empty_o   (ej_bufs_empty)
  );

  // ------------------------------------------------------------------------------------------
  // Performance events and idle flag (network document, "ori_ni_flit_port"). The ejection side
  // is idle with its buffers empty, no credit in its return register (a nonzero owed count
  // always comes with one) and no flit arriving.
  // ------------------------------------------------------------------------------------------
  // perf_o.inj per class: the OR of the class's physical VCs of the link register.
  localparam int unsigned VcPerClass = Cfg.vc_per_class;

  always_comb begin : perf_events
    perf_o = '0;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      perf_o.inj[c] = (|out_fwd_o.valid[c*VcPerClass+:VcPerClass]) && !link_perf_o.replay;
    end
    perf_o.ej = ej_valid_o & ej_ready_i;
  end

  assign ej_idle = ej_bufs_empty && (in_bwd_o.credit == '0) && (in_fwd_i.valid == '0) &&
      !ej_lnk_busy;
  assign idle_o = inj_idle && ej_idle;
  assign link_wake_o = inj_lnk_wake || ej_lnk_wake;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(IdleNoEvents, idle_o |-> (perf_o == '0), clk_i, rst_ni)
  // An idle port keeps its link outputs clear at the next edge unless something arrives.
  `ORI_ASSERT(IdleStaysQuiet, idle_o |=> ((out_fwd_o.valid == '0) && (in_bwd_o.credit == '0)),
              clk_i, rst_ni)

endmodule
