// ori_noc_ep: one endpoint of ori_noc (integration guide, "Top level"): the clock crossing
// ori_axi_cdc between the endpoint clock and the NoC clock, the network interface (ori_ni_mi
// or ori_ni_si, AXI4 or AXI4-Lite from Cfg.ep) and its ori_ni_flit_port toward the router's
// Local port, with the NI clock gate (ori_ni_gate) in front of the NI and the flit port.
// IsMi = 1: the endpoint is an AXI manager on mgr_req_i / mgr_rsp_o; IsMi = 0: an AXI
// subordinate on sub_req_o / sub_rsp_i. The unused pair is ignored (inputs) or zero (outputs).
// The quiesce request of the endpoint pin (qreq_i, endpoint clock) and of the QUIESCE_REQ
// register bit (NoC clock) are combined by the crossing; qack_o returns in the endpoint clock,
// and the acknowledge in the NoC clock is stat_o.quiesce_ack.
// The timeout timebase is registered here, so that the tick and the quasi-static limits reach
// the NI from a local flop (one cycle later than ori_cfg's, which moves no timeout by more than
// a cycle). Latency and handshakes: those of the units; no logic of its own on any data path.
`include "ori_assert.svh"

module ori_noc_ep #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   Router     = 0,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    parameter  type           aw_chan_t  = logic,
    parameter  type           w_chan_t   = logic,
    parameter  type           b_chan_t   = logic,
    parameter  type           ar_chan_t  = logic,
    parameter  type           r_chan_t   = logic,
    localparam ori_pkg::ep_e  Kind       = Cfg.ep              [Router],
    localparam bit            IsMi       = ori_pkg::is_mi(Kind)
) (
    // NoC clock; rst_noc_ni is the pin reset (the crossing synchronizes it itself), rst_noc_n
    // the NoC domain's synchronized reset
    input  logic                                       clk_noc_i,
    input  logic                                       rst_noc_ni,
    input  logic                                       rst_noc_n,
    // Endpoint clock and pin reset
    input  logic                                       clk_ep_i,
    input  logic                                       rst_ep_ni,
    // AXI manager endpoint (IsMi = 1): its requests and the MI's responses
    input  axi_req_t                                   mgr_req_i,
    output axi_rsp_t                                   mgr_rsp_o,
    // AXI subordinate endpoint (IsMi = 0): the SI's requests and its responses
    output axi_req_t                                   sub_req_o,
    input  axi_rsp_t                                   sub_rsp_i,
    // Quiesce: endpoint pins (endpoint clock) and register request / acknowledge (NoC clock)
    input  logic                                       qreq_i,
    output logic                                       qack_o,
    input  logic                                       reg_qreq_i,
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
  // AXI5 poison and data check at this interface (AXI network interface specification). An
  // interface without it has its AXI5 outputs tied here, after the clock crossing, so the
  // crossing's FIFO bits of those fields have no load and synthesis removes them.
  localparam bit Axi5 = ori_pkg::ep_axi5(Cfg, Router) && !Lite;

  `ORI_ASSERT_INIT(HasEndpoint, ori_pkg::is_mi(Kind) || ori_pkg::is_si(Kind))

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // Gated NoC clock of the NI and its flit port
  logic                             clk_ni;
  // AXI4 in the NoC clock, between the clock crossing and the network interface
  axi_req_t                         noc_axi_req;
  axi_rsp_t                         noc_axi_rsp;
  // Quiesce request and acknowledge at the network interface
  logic                             ni_qreq;
  logic                             ni_qack;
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
  always_ff @(posedge clk_noc_i or negedge rst_noc_n) begin : timebase_reg
    if (!rst_noc_n) begin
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
  assign ni_wake = (IsMi ? (noc_axi_req.aw_valid || noc_axi_req.w_valid || noc_axi_req.ar_valid)
                         : (noc_axi_rsp.b_valid || noc_axi_rsp.r_valid)) ||
      (|ej_fwd_i.valid) || (|inj_bwd_i.credit) || mi_node_req_i.req || inj_i.arm ||
      fence_clear_i || port_link_wake ||
      (Cfg.link_retry && (link_inj_i.fwd_arm || link_inj_i.bwd_arm));

  ori_ni_gate u_gate (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_n),
      .ni_idle_i   (ni_idle),
      .port_idle_i (port_idle),
      .wake_i      (ni_wake),
      .qreq_i      (ni_qreq),
      .qack_i      (ni_qack),
      .clkgate_en_i(clkgate_en_i),
      .scan_mode_i (scan_mode_i),
      .scan_en_i   (scan_en_i),
      .clk_o       (clk_ni)
  );

  // ------------------------------------------------------------------------------------------
  // Clock crossing and network interface
  // ------------------------------------------------------------------------------------------
  if (IsMi) begin : g_mi
    axi_rsp_t cdc_mgr_rsp;  // endpoint side of the crossing, before the AXI5 tie-off

    ori_axi_cdc #(
        .Cfg        (Cfg),
        .EpIsManager(1'b1),
        .Lite       (Lite),
        .aw_chan_t  (aw_chan_t),
        .w_chan_t   (w_chan_t),
        .b_chan_t   (b_chan_t),
        .ar_chan_t  (ar_chan_t),
        .r_chan_t   (r_chan_t),
        .axi_req_t  (axi_req_t),
        .axi_rsp_t  (axi_rsp_t)
    ) u_axi_cdc (
        .ep_clk_i     (clk_ep_i),
        .ep_rst_ni    (rst_ep_ni),
        .noc_clk_i    (clk_noc_i),
        .noc_rst_ni   (rst_noc_ni),
        .scan_mode_i  (scan_mode_i),
        .ep_qreq_i    (qreq_i),
        .ep_qack_o    (qack_o),
        .noc_qreq_i   (reg_qreq_i),
        .noc_qreq_o   (ni_qreq),
        .noc_qack_i   (ni_qack),
        .axi_mgr_req_i(mgr_req_i),
        .axi_mgr_rsp_o(cdc_mgr_rsp),
        .axi_sub_req_o(noc_axi_req),
        .axi_sub_rsp_i(noc_axi_rsp)
    );

    always_comb begin : mgr_rsp_axi5
      mgr_rsp_o = cdc_mgr_rsp;
      if (!Axi5) begin
        mgr_rsp_o.r.poison  = '0;
        mgr_rsp_o.r.datachk = '0;
      end
    end


    ori_ni_mi #(
        .Cfg      (Cfg),
        .NodeId   (Router),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_ni_mi (
        .clk_i          (clk_ni),
        .rst_ni         (rst_noc_n),
        .axi_req_i      (noc_axi_req),
        .axi_rsp_o      (noc_axi_rsp),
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
        .quiesce_req_i  (ni_qreq),
        .quiesce_ack_o  (ni_qack),
        .idle_o         (ni_idle),
        .perf_o         (mi_perf_o),
        .stat_o         (stat_o),
        .evt_o          (evt_o)
    );

    assign sub_req_o = '0;
    logic unused_mi;
    assign unused_mi = ^{sub_rsp_i, sub_limit_q, fence_clear_i};
  end else begin : g_si
    axi_req_t cdc_sub_req;  // endpoint side of the crossing, before the AXI5 tie-off

    ori_axi_cdc #(
        .Cfg        (Cfg),
        .EpIsManager(1'b0),
        .aw_chan_t  (aw_chan_t),
        .w_chan_t   (w_chan_t),
        .b_chan_t   (b_chan_t),
        .ar_chan_t  (ar_chan_t),
        .r_chan_t   (r_chan_t),
        .axi_req_t  (axi_req_t),
        .axi_rsp_t  (axi_rsp_t)
    ) u_axi_cdc (
        .ep_clk_i     (clk_ep_i),
        .ep_rst_ni    (rst_ep_ni),
        .noc_clk_i    (clk_noc_i),
        .noc_rst_ni   (rst_noc_ni),
        .scan_mode_i  (scan_mode_i),
        .ep_qreq_i    (qreq_i),
        .ep_qack_o    (qack_o),
        .noc_qreq_i   (reg_qreq_i),
        .noc_qreq_o   (ni_qreq),
        .noc_qack_i   (ni_qack),
        .axi_mgr_req_i(noc_axi_req),
        .axi_mgr_rsp_o(noc_axi_rsp),
        .axi_sub_req_o(cdc_sub_req),
        .axi_sub_rsp_i(sub_rsp_i)
    );

    always_comb begin : sub_req_axi5
      sub_req_o = cdc_sub_req;
      if (!Axi5) begin
        sub_req_o.aw.addrchk = '0;
        sub_req_o.w.poison   = '0;
        sub_req_o.w.datachk  = '0;
        sub_req_o.ar.addrchk = '0;
      end
    end


    ori_ni_si #(
        .Cfg      (Cfg),
        .NodeId   (Router),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_ni_si (
        .clk_i              (clk_ni),
        .rst_ni             (rst_noc_n),
        .axi_req_o          (noc_axi_req),
        .axi_rsp_i          (noc_axi_rsp),
        .inj_valid_o        (inj_valid),
        .inj_ready_i        (inj_ready),
        .inj_flit_o         (inj_flit),
        .ej_valid_i         (ej_valid),
        .ej_ready_o         (ej_ready),
        .ej_flit_i          (ej_flit),
        .timeout_tick_i     (tick_q),
        .sub_timeout_limit_i(sub_limit_q),
        .quiesce_req_i      (ni_qreq),
        .quiesce_ack_o      (ni_qack),
        .idle_o             (ni_idle),
        .stat_o             (stat_o),
        .fence_clear_i      (fence_clear_i),
        .evt_o              (evt_o)
    );

    assign mgr_rsp_o     = '0;
    assign mi_node_rsp_o = '0;
    assign mi_perf_o     = '0;
    logic unused_si;
    assign unused_si = ^{mgr_req_i, mi_node_req_i, limit_q};
  end

  // ------------------------------------------------------------------------------------------
  // NI flit port
  // ------------------------------------------------------------------------------------------
  ori_ni_flit_port #(
      .Cfg       (Cfg),
      .NodeId    (Router),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t),
      .ni_flit_t (ni_flit_t)
  ) u_flit_port (
      .clk_i      (clk_ni),
      .rst_ni     (rst_noc_n),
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
