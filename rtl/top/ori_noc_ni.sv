// ori_noc_ni: the network-interface partition of one endpoint of ori_noc (integration guide,
// "Partitions"): the NI (ori_ni_mi or ori_ni_si, AXI4 or AXI4-Lite from Cfg.ep) and its
// ori_ni_flit_port toward the router's Local port, both behind the NI clock gate
// (ori_ni_gate), and the registers of the timeout timebase. The clock crossing ori_axi_cdc
// is a partition of its own beside it. IsMi = 1: an MI, AXI4 from the crossing on
// axi_req_i / axi_rsp_o; IsMi = 0: an SI, AXI4 to the crossing on axi_req_o / axi_rsp_i. The
// unused pair is ignored (inputs) or zero (outputs). The quiesce request comes from the
// crossing (which combines the endpoint pin and the QUIESCE_REQ bit), the acknowledge goes
// back to it; stat_o.quiesce_ack is the NoC-clock copy for the register unit.
// Boundary: the flit port's link register and input-credit register face the router; the
// crossing's FIFOs face the AXI side; toward the router node the events, counters and state
// are registered on entry there. The timeout tick and limits are registered here (one cycle
// later than the register unit's, which moves no timeout by more than a cycle).
// Kind (endpoint kind) is a parameter, the position's router index a strap (node_i), so the
// NIs of one kind are one module.
// Latency and handshakes: those of the units; no logic of its own on any data path.
`include "ori_assert.svh"

module ori_noc_ni #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  ori_pkg::ep_e  Kind       = ori_pkg::EpMiAxi4,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    localparam bit            IsMi       = ori_pkg::is_mi(Kind)
) (
    // NoC clock and the NoC domain's synchronized reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Router index of this endpoint's position (strap, quasi-static): source of injected
    // flits, destination checked at ejection
    input  logic               [ori_pkg::MaxNodeW-1:0] node_i,
    // AXI4 in the NoC clock from the crossing (MI: its requests; SI: the responses)
    input  axi_req_t                                   axi_req_i,
    output axi_rsp_t                                   axi_rsp_o,
    output axi_req_t                                   axi_req_o,
    input  axi_rsp_t                                   axi_rsp_i,
    // Quiesce request from the crossing, acknowledge to it (NoC clock)
    input  logic                                       qreq_i,
    output logic                                       qack_o,
    // Link to and from the router's Local port
    output link_fwd_t                                  inj_fwd_o,
    input  link_bwd_t                                  inj_bwd_i,
    input  link_fwd_t                                  ej_fwd_i,
    output link_bwd_t                                  ej_bwd_o,
    // Node registers of the MI (address regions), from the error-log node; unused at an SI
    input  ori_pkg::node_req_t                         mi_node_req_i,
    output ori_pkg::node_rsp_t                         mi_node_rsp_o,
    // Timeout timebase and limits from ori_cfg
    input  logic                                       timeout_tick_i,
    input  logic               [ori_pkg::TimeoutW-1:0] timeout_limit_i,
    input  logic               [ori_pkg::TimeoutW-1:0] sub_timeout_limit_i,
    // Error events, injection, NI events toward the node of this router position
    output ori_pkg::err_evt_t                          hdr_err_o,
    output ori_pkg::err_evt_t                          pl_err_o,
    output ori_pkg::ni_evt_t                           evt_o,
    input  ori_pkg::inj_t                              inj_i,
    output logic                                       inj_fire_o,
    // Counters, quiesce and fence state toward the counter node
    output ori_pkg::ni_perf_t                          ni_perf_o,
    output ori_pkg::mi_perf_t                          mi_perf_o,
    output ori_pkg::ni_stat_t                          stat_o,
    input  logic                                       fence_clear_i,
    // Clock gating and scan
    input  logic                                       clkgate_en_i,
    input  logic                                       scan_mode_i,
    input  logic                                       scan_en_i,

    // Link layer of the flit port (link document), passed through
    output ori_pkg::link_evt_t  link_rx_evt_o,
    output ori_pkg::link_evt_t  link_tx_evt_o,
    output ori_pkg::link_perf_t link_perf_o,
    input  ori_pkg::link_inj_t  link_inj_i,
    output logic                link_inj_fwd_fire_o,
    output logic                link_inj_bwd_fire_o
);

  localparam int unsigned NumClasses = ori_pkg::NumClasses;
  localparam bit Lite = (Kind == ori_pkg::EpMiAxiLite) || (Kind == ori_pkg::EpSiAxiLite);

  `ORI_ASSERT_INIT(HasEndpoint, ori_pkg::is_mi(Kind) || ori_pkg::is_si(Kind))
  `ORI_ASSERT(NodeIsKind, Cfg.ep[node_i] == Kind, clk_i, rst_ni)

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // Gated NoC clock of the NI and its flit port
  logic                             clk_ni;
  logic                             ni_idle;
  logic                             ni_wake;
  logic                             port_idle;
  logic                             port_link_wake;
  // Class channels between the network interface and its flit port
  logic     [       NumClasses-1:0] inj_valid;
  logic     [       NumClasses-1:0] inj_ready;
  ni_flit_t [       NumClasses-1:0] inj_flit;
  logic     [       NumClasses-1:0] ej_valid;
  logic     [       NumClasses-1:0] ej_ready;
  ni_flit_t [       NumClasses-1:0] ej_flit;
  // Timebase registers
  logic                             tick_q;
  logic     [ori_pkg::TimeoutW-1:0] limit_q;
  logic     [ori_pkg::TimeoutW-1:0] sub_limit_q;

  // ------------------------------------------------------------------------------------------
  // Timeout timebase, registered per endpoint
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : timebase_reg
    if (!rst_ni) begin
      tick_q      <= 1'b0;
      limit_q     <= '0;
      sub_limit_q <= '0;
    end else begin
      tick_q      <= timeout_tick_i;
      limit_q     <= timeout_limit_i;
      sub_limit_q <= sub_timeout_limit_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // NI clock gate: on while anything arrives for the NI or its flit port, while either holds
  // state, and while a quiesce request or acknowledge is changing (ori_ni_gate).
  // ------------------------------------------------------------------------------------------
  // An MI receives requests from the crossing, an SI responses. With the link layer the flit
  // port's link wake-up (a changed control or backward word) and an armed link injection count
  // as arrivals too.
  assign ni_wake = (IsMi ? (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid)
                         : (axi_rsp_i.b_valid || axi_rsp_i.r_valid)) ||
      (|ej_fwd_i.valid) || (|inj_bwd_i.credit) || mi_node_req_i.req || inj_i.arm ||
      fence_clear_i || port_link_wake ||
      (Cfg.link_retry && (link_inj_i.fwd_arm || link_inj_i.bwd_arm));

  ori_ni_gate u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ni_idle_i   (ni_idle),
      .port_idle_i (port_idle),
      .wake_i      (ni_wake),
      .qreq_i      (qreq_i),
      .qack_i      (qack_o),
      .clkgate_en_i(clkgate_en_i),
      .scan_mode_i (scan_mode_i),
      .scan_en_i   (scan_en_i),
      .clk_o       (clk_ni)
  );

  // ------------------------------------------------------------------------------------------
  // Network interface
  // ------------------------------------------------------------------------------------------
  if (IsMi) begin : g_mi
    ori_ni_mi #(
        .Cfg      (Cfg),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_ni_mi (
        .clk_i          (clk_ni),
        .rst_ni         (rst_ni),
        .axi_req_i      (axi_req_i),
        .axi_rsp_o      (axi_rsp_o),
        .inj_valid_o    (inj_valid),
        .inj_ready_i    (inj_ready),
        .inj_flit_o     (inj_flit),
        .ej_valid_i     (ej_valid),
        .ej_ready_o     (ej_ready),
        .ej_flit_i      (ej_flit),
        .node_req_i     (mi_node_req_i),
        .node_rsp_o     (mi_node_rsp_o),
        .timeout_tick_i (tick_q),
        .timeout_limit_i(limit_q),
        .quiesce_req_i  (qreq_i),
        .quiesce_ack_o  (qack_o),
        .idle_o         (ni_idle),
        .perf_o         (mi_perf_o),
        .stat_o         (stat_o),
        .evt_o          (evt_o)
    );

    assign axi_req_o = '0;
    logic unused_mi;
    assign unused_mi = ^{axi_rsp_i, sub_limit_q, fence_clear_i};
  end else begin : g_si
    ori_ni_si #(
        .Cfg      (Cfg),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_ni_si (
        .clk_i              (clk_ni),
        .rst_ni             (rst_ni),
        .axi_req_o          (axi_req_o),
        .axi_rsp_i          (axi_rsp_i),
        .inj_valid_o        (inj_valid),
        .inj_ready_i        (inj_ready),
        .inj_flit_o         (inj_flit),
        .ej_valid_i         (ej_valid),
        .ej_ready_o         (ej_ready),
        .ej_flit_i          (ej_flit),
        .timeout_tick_i     (tick_q),
        .sub_timeout_limit_i(sub_limit_q),
        .quiesce_req_i      (qreq_i),
        .quiesce_ack_o      (qack_o),
        .idle_o             (ni_idle),
        .stat_o             (stat_o),
        .fence_clear_i      (fence_clear_i),
        .evt_o              (evt_o)
    );

    assign axi_rsp_o     = '0;
    assign mi_node_rsp_o = '0;
    assign mi_perf_o     = '0;
    logic unused_si;
    assign unused_si = ^{axi_req_i, mi_node_req_i, limit_q};
  end

  // ------------------------------------------------------------------------------------------
  // NI flit port
  // ------------------------------------------------------------------------------------------
  ori_ni_flit_port #(
      .Cfg       (Cfg),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t),
      .ni_flit_t (ni_flit_t)
  ) u_flit_port (
      .clk_i      (clk_ni),
      .rst_ni     (rst_ni),
      .node_i     (node_i),
      .inj_valid_i(inj_valid),
      .inj_ready_o(inj_ready),
      .inj_flit_i (inj_flit),
      .ej_valid_o (ej_valid),
      .ej_ready_i (ej_ready),
      .ej_flit_o  (ej_flit),
      .out_fwd_o  (inj_fwd_o),
      .out_bwd_i  (inj_bwd_i),
      .in_fwd_i   (ej_fwd_i),
      .in_bwd_o   (ej_bwd_o),
      .hdr_err_o  (hdr_err_o),
      .pl_err_o   (pl_err_o),
      .inj_i      (inj_i),
      .inj_fire_o (inj_fire_o),
      .perf_o     (ni_perf_o),
      .idle_o     (port_idle),
      .link_wake_o(port_link_wake),

      .link_rx_evt_o      (link_rx_evt_o),
      .link_tx_evt_o      (link_tx_evt_o),
      .link_perf_o        (link_perf_o),
      .link_inj_i         (link_inj_i),
      .link_inj_fwd_fire_o(link_inj_fwd_fire_o),
      .link_inj_bwd_fire_o(link_inj_bwd_fire_o)
  );

endmodule
