// ori_router: virtual-channel wormhole router with two pipeline stages, after "TPNoC: An
// Efficient Topology Reconfigurable NoC Generator", section 3.2.2; the error handling is the
// team's own specification (router document, section "Errors").
// Stage 1: per input port (ori_router_input) header check, VC buffer write or bypass, route
// computation, then VC allocation (ori_router_vc_alloc) and input-first switch allocation
// (ori_router_sw_alloc) in the same cycle; the winner of each input port goes into its stage-1
// register and its credit is consumed at the output (ori_router_output).
// Stage 2: payload check and correction of each stage-1 register, crossbar, output link
// register. Zero load: a flit on in_fwd_i in t is on out_fwd_o in t+1, at the next router t+2.
// Links: per-VC credits; in_bwd_o, out_fwd_o are registers; out_bwd_i credits usable on
// arrival. Node registers: route table, one-cycle ack. Absent ports (ori_pkg::port_en): no
// logic, outputs zero, inputs ignored.
// Error injection (reliability document): inj_i[p] flips codeword bits of an armed-VC flit
// entering out_fwd_o[p], inj_fire_o[p] marks that cycle.
// Clock gate (router document, "Clock gating"): every register runs on the output of one
// ori_tech_clkgate, enabled while anything arrives or is held, for GateHoldCycles after, and
// always while clkgate_en_i is 0 or in scan; the wake-up is combinational from the link
// wires, so it costs no cycle. perf_o and gated_o go to the counter node (ungated clock).
// Link layer (Cfg.link_retry, link document): a receiver per input, a sender per output port.
// inj_i, link_inj_i, clkgate_en_i and the scan inputs default to zero when unconnected.
// PortEn is the port set (a parameter: it decides what hardware exists); the position (mesh
// coordinates, input-port phase labels, route-table reset entries) is strap_i, quasi-static,
// tied from ori_strap_pkg::router_strap, so routers of one port set are one module.
`include "ori_assert.svh"

module ori_router #(
    parameter ori_pkg::cfg_t                         Cfg            = ori_cfg_pkg::EdgeCfg,
    parameter logic          [ori_pkg::NumPorts-1:0] PortEn         = '1,
    parameter type                                   hdr_t          = logic,
    parameter type                                   flit_t         = logic,
    parameter type                                   link_fwd_t     = logic,
    parameter type                                   link_bwd_t     = logic,
    // Cycles the clock stays on after the last activity (hysteresis of the clock gate)
    parameter int unsigned                           GateHoldCycles = 4
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Position straps (quasi-static; the node and chain fields are not read here)
    input ori_pkg::strap_t strap_i,
    // Input links, indexed by ori_pkg::port_e
    input link_fwd_t [ori_pkg::NumPorts-1:0] in_fwd_i,
    output link_bwd_t [ori_pkg::NumPorts-1:0] in_bwd_o,
    // Output links
    output link_fwd_t [ori_pkg::NumPorts-1:0] out_fwd_o,
    input link_bwd_t [ori_pkg::NumPorts-1:0] out_bwd_i,
    // Node registers (status chain): route table
    input ori_pkg::node_req_t node_req_i,
    output ori_pkg::node_rsp_t node_rsp_o,
    // Error events, per input port
    output ori_pkg::err_evt_t [ori_pkg::NumPorts-1:0] hdr_err_o,
    output ori_pkg::err_evt_t [ori_pkg::NumPorts-1:0] pl_err_o,
    // Error injection per output port (reliability specification)
    input ori_pkg::inj_t [ori_pkg::NumPorts-1:0] inj_i = '0,
    output logic [ori_pkg::NumPorts-1:0] inj_fire_o,
    // Clock gating and test controls (ungated domain, quasi-static)
    input logic clkgate_en_i = 1'b0,  // CTRL.clkgate_en
    input logic scan_mode_i = 1'b0,
    input logic scan_en_i = 1'b0,
    // Performance events per output port, and the gated-cycle flag, for the counter node
    output ori_pkg::port_perf_t [ori_pkg::NumPorts-1:0] perf_o,
    output logic gated_o,  // this cycle's edge is off
    // Link layer: receiver events per input port, sender events and counters per output port,
    // injection (fwd_mask at output port p, bwd_mask at the backward word of input port p)
    output ori_pkg::link_evt_t [ori_pkg::NumPorts-1:0] link_rx_evt_o,
    output ori_pkg::link_evt_t [ori_pkg::NumPorts-1:0] link_tx_evt_o,
    output ori_pkg::link_perf_t [ori_pkg::NumPorts-1:0] link_perf_o,
    input ori_pkg::link_inj_t [ori_pkg::NumPorts-1:0] link_inj_i = '0,
    output logic [ori_pkg::NumPorts-1:0] link_inj_fwd_fire_o,
    output logic [ori_pkg::NumPorts-1:0] link_inj_bwd_fire_o
);

  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam int unsigned NumVc = ori_pkg::num_vc(Cfg);
  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(RoutersFitStrap, NumRouters <= ori_pkg::MaxRouters)
  `ORI_ASSERT_INIT(HdrTypeWidth, $bits(hdr_t) == ori_pkg::hdr_w(Cfg))
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::link_fwd_w(Cfg))
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))
  `ORI_ASSERT_INIT(TwoPortsOrMore, $countones(PortEn) >= 2)
  `ORI_ASSERT_INIT(GateHoldInRange, GateHoldCycles <= 15)

  // ------------------------------------------------------------------------------------------
  // Clock gate. clk_gated clocks every register of the router; the enable is computed below
  // from the link wires and the router's registers.
  // ------------------------------------------------------------------------------------------
  logic clk_gated;
  logic gate_en;
  logic test_en;

  assign test_en = scan_mode_i || scan_en_i;

  ori_tech_clkgate u_clkgate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  // ------------------------------------------------------------------------------------------
  // Route table and node registers
  // ------------------------------------------------------------------------------------------
  ori_pkg::route_entry_t [NumRouters-1:0][1:0] tbl_entry;
  logic                  [NumRouters-1:0][1:0] tbl_par;

  ori_router_route_tbl #(
      .Cfg(Cfg)
  ) u_route_tbl (
      .clk_i      (clk_gated),
      .rst_ni     (rst_ni),
      .strap_tbl_i(strap_i.tbl),
      .node_req_i (node_req_i),
      .node_rsp_o (node_rsp_o),
      .tbl_entry_o(tbl_entry),
      .tbl_par_o  (tbl_par)
  );

  // ------------------------------------------------------------------------------------------
  // Signals between the units: [in] or [out] first, then VC, then port.
  // ------------------------------------------------------------------------------------------
  logic  [NumPorts-1:0][   NumVc-1:0]               va_req;
  logic  [NumPorts-1:0][   NumVc-1:0]               sa_req;
  logic  [NumPorts-1:0][   NumVc-1:0]               sa_nonspec;
  logic  [NumPorts-1:0][   NumVc-1:0][NumPorts-1:0] req_port;
  logic  [NumPorts-1:0][   NumVc-1:0][   NumVc-1:0] req_ovc;  // output VC of req_port
  logic  [NumPorts-1:0][   NumVc-1:0]               front_ok;
  logic  [NumPorts-1:0][   NumVc-1:0]               front_tail;
  logic  [NumPorts-1:0][   NumVc-1:0]               va_gnt;
  logic  [NumPorts-1:0][   NumVc-1:0]               sa_sel;
  logic  [NumPorts-1:0][   NumVc-1:0]               sa_gnt;
  logic  [NumPorts-1:0][NumPorts-1:0]               out_sel;  // [out][in]
  logic  [NumPorts-1:0][   NumVc-1:0]               out_consume;  // [out][vc]
  logic  [NumPorts-1:0][   NumVc-1:0]               out_release;  // [out][vc]
  logic  [NumPorts-1:0][   NumVc-1:0]               credit_avail;  // [out][vc]
  logic  [NumPorts-1:0][   NumVc-1:0]               vc_free;  // [out][vc]
  flit_t [NumPorts-1:0]                             st2_flit;  // [in]
  logic  [NumPorts-1:0][NumPorts-1:0]               in_stall;  // [in][out]
  logic  [NumPorts-1:0]                             in_busy;  // [in] unit and link layer
  logic  [NumPorts-1:0]                             in_unit_busy;  // [in]
  logic  [NumPorts-1:0]                             out_lnk_busy;  // [out] link sender
  logic  [NumPorts-1:0]                             in_lnk_wake;  // [in] link receiver
  logic  [NumPorts-1:0]                             out_lnk_wake;  // [out] link sender
  logic  [NumPorts-1:0]                             out_fwd;  // [out] stage 2 holds a flit

  // The link layer's activity of a port joins its input unit's busy flag (both ends of the
  // port's links), which the clock-gate enable reads.
  assign in_busy = in_unit_busy | out_lnk_busy;

  // ------------------------------------------------------------------------------------------
  // Input ports
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_in
    if (PortEn[p]) begin : g_present
      ori_router_input #(
          .Cfg       (Cfg),
          .PortEn    (PortEn),
          .InPort    (ori_pkg::port_e'(p)),
          .hdr_t     (hdr_t),
          .flit_t    (flit_t),
          .link_fwd_t(link_fwd_t),
          .link_bwd_t(link_bwd_t)
      ) u_input (
          .clk_i         (clk_gated),
          .rst_ni        (rst_ni),
          .my_x_i        (strap_i.x),
          .my_y_i        (strap_i.y),
          .phase_i       (strap_i.phase[p]),
          .in_fwd_i      (in_fwd_i[p]),
          .in_bwd_o      (in_bwd_o[p]),
          .tbl_entry_i   (tbl_entry),
          .tbl_par_i     (tbl_par),
          .va_req_o      (va_req[p]),
          .sa_req_o      (sa_req[p]),
          .sa_nonspec_o  (sa_nonspec[p]),
          .port_o        (req_port[p]),
          .ovc_o         (req_ovc[p]),
          .front_ok_o    (front_ok[p]),
          .front_tail_o  (front_tail[p]),
          .credit_avail_i(credit_avail),
          .vc_free_i     (vc_free),
          .va_gnt_i      (va_gnt[p]),
          .sa_sel_i      (sa_sel[p]),
          .sa_gnt_i      (sa_gnt[p]),
          .st2_flit_o    (st2_flit[p]),
          .hdr_err_o     (hdr_err_o[p]),
          .pl_err_o      (pl_err_o[p]),

          .link_rx_evt_o  (link_rx_evt_o[p]),
          .link_inj_i     (link_inj_i[p]),
          .link_inj_fire_o(link_inj_bwd_fire_o[p]),
          .stall_o        (in_stall[p]),
          .busy_o         (in_unit_busy[p]),
          .wake_o         (in_lnk_wake[p])
      );
    end else begin : g_absent
      assign in_bwd_o[p]            = '0;
      assign in_stall[p]            = '0;
      assign in_unit_busy[p]        = 1'b0;
      assign in_lnk_wake[p]         = 1'b0;
      assign link_rx_evt_o[p]       = '0;
      assign link_inj_bwd_fire_o[p] = 1'b0;
      assign va_req[p]              = '0;
      assign sa_req[p]              = '0;
      assign sa_nonspec[p]          = '0;
      assign req_port[p]            = '0;
      assign req_ovc[p]             = '0;
      assign front_ok[p]            = '0;
      assign front_tail[p]          = '0;
      assign st2_flit[p]            = '0;
      assign hdr_err_o[p]           = '0;
      assign pl_err_o[p]            = '0;

      logic unused_in;
      assign unused_in = ^{in_fwd_i[p], va_gnt[p], sa_sel[p], sa_gnt[p]};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Allocators
  // ------------------------------------------------------------------------------------------
  ori_router_vc_alloc #(
      .NumPorts  (NumPorts),
      .NumVc     (NumVc),
      .VcPerClass(Cfg.vc_per_class),
      .PortEn    (PortEn)
  ) u_vc_alloc (
      .clk_i    (clk_gated),
      .rst_ni   (rst_ni),
      .req_i    (va_req),
      .port_i   (req_port),
      .ovc_i    (req_ovc),
      .ok_i     (front_ok),
      .gnt_o    (va_gnt),
      .release_i(out_release),
      .free_o   (vc_free),
      .fwd_sel_i(out_sel),
      .fwd_vc_i (out_consume)
  );

  ori_router_sw_alloc #(
      .NumPorts  (NumPorts),
      .NumVc     (NumVc),
      .VcPerClass(Cfg.vc_per_class),
      .PortEn    (PortEn)
  ) u_sw_alloc (
      .clk_i    (clk_gated),
      .rst_ni   (rst_ni),
      .req_i    (sa_req),
      .nonspec_i(sa_nonspec),
      .port_i   (req_port),
      .ovc_i    (req_ovc),
      .va_gnt_i (va_gnt),
      .ok_i     (front_ok),
      .tail_i   (front_tail),
      .in_sel_o (sa_sel),
      .gnt_o    (sa_gnt),
      .out_sel_o(out_sel),
      .consume_o(out_consume),
      .release_o(out_release)
  );

  // ------------------------------------------------------------------------------------------
  // Output ports
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    if (PortEn[p]) begin : g_present
      ori_router_output #(
          .Cfg       (Cfg),
          .OutPort   (ori_pkg::port_e'(p)),
          .flit_t    (flit_t),
          .link_fwd_t(link_fwd_t),
          .link_bwd_t(link_bwd_t)
      ) u_output (
          .clk_i         (clk_gated),
          .rst_ni        (rst_ni),
          .sel_i         (out_sel[p]),
          .consume_i     (out_consume[p]),
          .credit_avail_o(credit_avail[p]),
          .st2_flit_i    (st2_flit),
          .out_fwd_o     (out_fwd_o[p]),
          .out_bwd_i     (out_bwd_i[p]),
          .inj_i         (inj_i[p]),
          .inj_fire_o    (inj_fire_o[p]),

          .link_tx_evt_o  (link_tx_evt_o[p]),
          .link_perf_o    (link_perf_o[p]),
          .link_inj_i     (link_inj_i[p]),
          .link_inj_fire_o(link_inj_fwd_fire_o[p]),
          .link_busy_o    (out_lnk_busy[p]),
          .link_wake_o    (out_lnk_wake[p]),
          .fwd_o          (out_fwd[p])
      );
    end else begin : g_absent
      assign out_fwd_o[p]           = '0;
      assign out_fwd[p]             = 1'b0;
      assign credit_avail[p]        = '0;
      assign inj_fire_o[p]          = 1'b0;
      assign link_tx_evt_o[p]       = '0;
      assign link_perf_o[p]         = '0;
      assign link_inj_fwd_fire_o[p] = 1'b0;
      assign out_lnk_busy[p]        = 1'b0;
      assign out_lnk_wake[p]        = 1'b0;

      logic unused_out;
      assign unused_out = ^{out_bwd_i[p], out_sel[p], out_consume[p], inj_i[p], link_inj_i[p]};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Performance events per output port (router document, "Performance events"): flit from
  // the stage-2 select register, held from the output VC busy flags, stall from the request
  // terms of the input ports; no logic is added to any path inside the router.
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] out_stall;
  logic [NumPorts-1:0] out_held;

  always_comb begin : perf_events
    for (int unsigned o = 0; o < NumPorts; o++) begin
      out_stall[o] = 1'b0;
      for (int unsigned i = 0; i < NumPorts; i++) begin
        out_stall[o] = out_stall[o] || in_stall[i][o];
      end
      out_stall[o]    = out_stall[o] && PortEn[o];
      out_held[o]     = !(&vc_free[o]) && PortEn[o];
      perf_o[o].flit  = out_fwd[o];
      perf_o[o].stall = out_stall[o];
      perf_o[o].busy  = out_fwd[o] || out_held[o] || out_stall[o];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Clock-gate enable (router document, "Clock gating"). The enable is a short function of flop
  // outputs: an arrival (a flit or credit on a present port's link wires, with the link layer a
  // changed control or backward word (the receiver's and sender's wake_o: link wires compared
  // with local registers), a node access, an armed error or link injection: registers of the
  // neighbours, the status node and the error log),
  // the hysteresis count, or clkgate_en_i = 0. The count is loaded in every cycle with an
  // arrival or with work held in a register (input ports, stage 2, link registers, held output
  // VCs, the node response); those busy terms, deep in the router, only reach its D input. They
  // need no faster path: the router holds work only after an arrival, which loads the count, so
  // whenever it is busy the count is nonzero (assertion BusyCovered). The gate's latch is
  // transparent while clk_i is low, so a flit arriving in a cycle opens the edge that ends it:
  // a wake-up costs no cycle.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned HoldW = 4;

  `ORI_ASSERT_INIT(GateHoldCoversBusy, GateHoldCycles >= 1)

  logic [NumPorts-1:0] port_arrive;
  logic [NumPorts-1:0] port_busy;
  logic                arrive;
  logic                busy;
  logic [   HoldW-1:0] hold_q;
  logic [   HoldW-1:0] hold_d;
  logic                hold_on;

  always_comb begin : activity
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_arrive[p] = PortEn[p] && ((|in_fwd_i[p].valid) || (|out_bwd_i[p].credit) ||
                                     inj_i[p].arm || in_lnk_wake[p] || out_lnk_wake[p] ||
                                     (Cfg.link_retry &&
                                      (link_inj_i[p].fwd_arm || link_inj_i[p].bwd_arm)));
      port_busy[p] = in_busy[p] || out_fwd[p] || (|out_fwd_o[p].valid) || out_held[p];
    end
    arrive = (|port_arrive) || node_req_i.req;
    busy   = (|port_busy) || node_rsp_o.ack;
  end

  // Hysteresis: loaded in every active cycle, counts down on the (still running) gated clock.
  always_comb begin : hold_next
    hold_d = hold_q;
    if (arrive || busy) begin
      hold_d = HoldW'(GateHoldCycles);
    end else if (hold_q != '0) begin
      hold_d = hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin : hold_reg
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_on = (hold_q != '0);
  assign gate_en = !clkgate_en_i || arrive || hold_on;
  assign gated_o = !(gate_en || test_en);

  // The node index and chain index are the status node's.
  logic unused_strap;
  assign unused_strap = ^{strap_i.node, strap_i.chain};

  // Work held in a register always finds the clock enabled without the busy terms.
  `ORI_ASSERT(BusyCovered, busy |-> (hold_on || arrive), clk_i, rst_ni)

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // On the ungated clock: in a cycle whose edge is gated off no event is reported and no link
  // output is set (a held value would otherwise be seen again in every gated cycle).
  `ORI_ASSERT(GatedNoPerf, gated_o |-> (perf_o == '0), clk_i, rst_ni)
  logic [NumPorts-1:0] link_out_set;

  always_comb begin : link_out_collect
    for (int unsigned p = 0; p < NumPorts; p++) begin
      link_out_set[p] = (|out_fwd_o[p].valid) || (|in_bwd_o[p].credit);
    end
  end

  `ORI_ASSERT(GatedNoLinkOut, gated_o |-> (link_out_set == '0), clk_i, rst_ni)
  `ORI_ASSERT(GatedNoNodeRsp, gated_o |-> !node_rsp_o.ack, clk_i, rst_ni)
  // Straps are tied at the top: constant while the clock runs, the coordinates inside the
  // mesh of a dimension-order router.
  `ORI_ASSERT(StrapStable, $stable(strap_i), clk_i, rst_ni)
  if (Cfg.routing != ori_pkg::RouteUpdown) begin : g_strap_assert
    `ORI_ASSERT(StrapInMesh, (32'(strap_i.x) < Cfg.mesh_x) && (32'(strap_i.y) < Cfg.mesh_y), clk_i,
                rst_ni)
  end
  `ORI_ASSERT(NoGatingWhenOff, (!clkgate_en_i || test_en) |-> !gated_o, clk_i, rst_ni)
  `ORI_ASSERT(HoldInRange, hold_q <= HoldW'(GateHoldCycles), clk_i, rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert
    // Nothing is granted to or from an absent port.
    if (!PortEn[p]) begin : g_absent_assert
      `ORI_ASSERT(NoGrantToAbsent, (out_sel[p] == '0) && (out_consume[p] == '0), clk_i, rst_ni)
      `ORI_ASSERT(NoGrantFromAbsent, (sa_gnt[p] == '0) && (va_gnt[p] == '0), clk_i, rst_ni)
      `ORI_ASSERT(NoPerfOnAbsent, perf_o[p] == '0, clk_i, rst_ni)
    end else begin : g_present_assert
      // With the link layer a damaged valid is the receiver's to detect and reject.
      if (!Cfg.link_retry) begin : g_valid_assert
        `ORI_ASSERT_ONEHOT0(InValidOnehot, in_fwd_i[p].valid, clk_i, rst_ni)
      end
      `ORI_ASSERT(FlitIsBusy, perf_o[p].flit |-> perf_o[p].busy, clk_i, rst_ni)
      `ORI_ASSERT(StallIsBusy, perf_o[p].stall |-> perf_o[p].busy, clk_i, rst_ni)
    end
  end

endmodule
