// ori_noc: the Oriole-NoC fabric of one configuration (integration guide, "Top level",
// "Partitions"), built from four partition modules and nothing else but wires and the NoC
// reset synchronizer: ori_noc_cfg (APB4 crossing, register unit), per router r one
// ori_noc_router_node (router, chain stop, error-log node, counter node, link-layer log) on
// the status chain 0 .. N-1, joined to its neighbours' facing ports (ori_pkg::neighbor), and
// per endpoint e at router ori_pkg::ep_router(Cfg, e) the crossing ori_axi_cdc and the NI
// ori_noc_ni on the router's Local port. Router nodes take their port set and endpoint kind
// as parameters and their position as straps tied here (ori_strap_pkg::router_strap), so the
// nodes of one shape are one module.
// Resets: rst_noc_ni is synchronized here (ori_rst_sync), rst_cfg_ni in ori_noc_cfg; the
// endpoint resets and rst_noc_ni are synchronized into both domains of each crossing inside
// it. scan_mode_i makes every reset synchronizer pass its pin reset and turns every clock gate
// on, as does scan_en_i for the gates.
// Latency and handshakes: none of its own; AXI4 valid/ready at the endpoint ports, APB4 at
// the configuration port, four-phase qreq_i / qack_o per endpoint, credit flow control inside
// (units' documents).
`include "ori_assert.svh"
`include "ori_axi_typedef.svh"

module ori_noc #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    parameter  type           axi_req_t  = logic,
    parameter  type           axi_rsp_t  = logic,
    parameter  type           apb_req_t  = logic,
    parameter  type           apb_rsp_t  = logic,
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumMi      = ori_pkg::num_mi(Cfg),
    localparam int unsigned   NumSi      = ori_pkg::num_si(Cfg)
) (
    // NoC clock and reset
    input  logic                 clk_noc_i,
    input  logic                 rst_noc_ni,
    // Configuration clock, reset and APB4 subordinate port
    input  logic                 clk_cfg_i,
    input  logic                 rst_cfg_ni,
    input  apb_req_t             apb_req_i,
    output apb_rsp_t             apb_rsp_o,
    // Endpoint clocks and resets, indexed by endpoint (ascending router order)
    input  logic     [NumEp-1:0] clk_ep_i,
    input  logic     [NumEp-1:0] rst_ep_ni,
    // Manager interfaces: AXI4 subordinate ports, indexed by MI (ascending router order)
    input  axi_req_t [NumMi-1:0] mi_req_i,
    output axi_rsp_t [NumMi-1:0] mi_rsp_o,
    // Subordinate interfaces: AXI4 manager ports, indexed by SI (ascending router order)
    output axi_req_t [NumSi-1:0] si_req_o,
    input  axi_rsp_t [NumSi-1:0] si_rsp_i,
    // Quiesce request and acknowledge per endpoint, four-phase (endpoint clock of each)
    input  logic     [NumEp-1:0] qreq_i,
    output logic     [NumEp-1:0] qack_o,
    // Level interrupts (NoC clock domain, register outputs)
    output logic                 irq_error_o,
    output logic                 irq_timeout_o,
    // Test: scan mode (clock gates on, reset synchronizers pass the pin) and scan shift enable
    input  logic                 scan_mode_i,
    input  logic                 scan_en_i
);

  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  // APB4 bundles: 32-bit registers at byte addresses (register specification).
  localparam int unsigned ApbAddrW = 32;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbCtrlW = 6;  // psel, penable, pwrite, pprot[2:0]
  localparam int unsigned ApbRspCtrlW = 2;  // pready, pslverr

  // MI (SI) index of a router with an MI (SI): the number of MIs (SIs) at lower routers.
  function automatic int unsigned mi_index(input int unsigned router);
    int unsigned count;
    count = 0;
    for (int unsigned r = 0; r < router; r++) begin
      if (ori_pkg::is_mi(Cfg.ep[r])) count++;
    end
    return count;
  endfunction

  function automatic int unsigned si_index(input int unsigned router);
    int unsigned count;
    count = 0;
    for (int unsigned r = 0; r < router; r++) begin
      if (ori_pkg::is_si(Cfg.ep[r])) count++;
    end
    return count;
  endfunction

  // Endpoint index of a router with an endpoint: the number of endpoints at lower routers.
  function automatic int unsigned ep_index(input int unsigned router);
    int unsigned count;
    count = 0;
    for (int unsigned r = 0; r < router; r++) begin
      if (Cfg.ep[r] != ori_pkg::EpNone) count++;
    end
    return count;
  endfunction

  // Channel types of the clock-crossing FIFOs, from the configuration's AXI widths; the
  // bundles passed in must have the same widths (checked below).
  `ORI_TYPEDEF_AXI(cdc_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  // ------------------------------------------------------------------------------------------
  // Elaboration checks. The units check the flit and link types against Cfg themselves.
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(HasMi, NumMi >= 1)
  `ORI_ASSERT_INIT(HasSi, NumSi >= 1)
  `ORI_ASSERT_INIT(EpCount, NumEp == NumMi + NumSi)
  `ORI_ASSERT_INIT(AxiReqTypeWidth, $bits(axi_req_t) == $bits(cdc_axi_req_t))
  `ORI_ASSERT_INIT(AxiRspTypeWidth, $bits(axi_rsp_t) == $bits(cdc_axi_rsp_t))
  `ORI_ASSERT_INIT(ApbReqTypeWidth, $bits(apb_req_t)
                   == ApbCtrlW + ApbAddrW + ApbDataW + ApbDataW / 8)
  `ORI_ASSERT_INIT(ApbRspTypeWidth, $bits(apb_rsp_t) == ApbRspCtrlW + ApbDataW)

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // Synchronized reset of the NoC domain
  logic                                                        rst_noc_n;
  // Status chain: word r enters the stop of router r; word NumRouters returns to ori_cfg
  ori_pkg::chain_t     [           NumRouters:0]               chain;
  // Summary chain of the error-log nodes, the same order
  ori_rel_pkg::sum_t   [           NumRouters:0]               err_sum;
  // Router links, indexed [router][ori_pkg::port_e]
  link_fwd_t           [         NumRouters-1:0][NumPorts-1:0] rtr_in_fwd;
  link_bwd_t           [         NumRouters-1:0][NumPorts-1:0] rtr_in_bwd;
  link_fwd_t           [         NumRouters-1:0][NumPorts-1:0] rtr_out_fwd;
  link_bwd_t           [         NumRouters-1:0][NumPorts-1:0] rtr_out_bwd;
  // Endpoint links between the NI flit ports and the routers' Local ports
  link_fwd_t           [              NumEp-1:0]               ep_inj_fwd;  // NI to router
  link_bwd_t           [              NumEp-1:0]               ep_inj_bwd;
  link_fwd_t           [              NumEp-1:0]               ep_ej_fwd;  // router to NI
  link_bwd_t           [              NumEp-1:0]               ep_ej_bwd;
  // MI node registers, from the error-log node of the MI's router
  ori_pkg::node_req_t  [              NumEp-1:0]               mi_node_req;
  ori_pkg::node_rsp_t  [              NumEp-1:0]               mi_node_rsp;
  // Control from the register unit
  logic                                                        clkgate_en;
  ori_pkg::cnt_ctrl_t                                          cnt_ctrl;
  logic                [ori_pkg::MaxRouters-1:0]               quiesce_req;
  logic                [ori_pkg::MaxRouters-1:0]               quiesce_ack;
  // Timeout timebase of the NIs: a one-cycle tick every TIMEOUT_PRESCALE + 1 cycles and the
  // limits TIMEOUT_LIMIT and SI_TIMEOUT_LIMIT in ticks, registered in ori_cfg (AXI interface
  // specification, "Timeout"); quasi-static broadcast to every MI and SI.
  logic                                                        timeout_tick;
  logic                [  ori_pkg::TimeoutW-1:0]               timeout_limit;
  logic                [  ori_pkg::TimeoutW-1:0]               si_timeout_limit;
  // Endpoint events, injection, counters and state, per endpoint
  ori_pkg::err_evt_t   [              NumEp-1:0]               ni_hdr_err;
  ori_pkg::err_evt_t   [              NumEp-1:0]               ni_pl_err;
  ori_pkg::ni_evt_t    [              NumEp-1:0]               ni_evt;
  ori_pkg::inj_t       [              NumEp-1:0]               ni_inj;
  logic                [              NumEp-1:0]               ni_inj_fire;
  ori_pkg::ni_perf_t   [              NumEp-1:0]               ni_perf;
  ori_pkg::mi_perf_t   [              NumEp-1:0]               mi_perf;
  ori_pkg::ni_stat_t   [              NumEp-1:0]               ni_stat;
  logic                [              NumEp-1:0]               ni_fence_clear;
  // The same for the NI flit port of each endpoint
  ori_pkg::link_evt_t  [              NumEp-1:0]               ni_link_rx_evt;
  ori_pkg::link_evt_t  [              NumEp-1:0]               ni_link_tx_evt;
  ori_pkg::link_perf_t [              NumEp-1:0]               ni_link_perf;
  ori_pkg::link_inj_t  [              NumEp-1:0]               ni_link_inj;
  logic                [              NumEp-1:0]               ni_link_fwd_fire;
  logic                [              NumEp-1:0]               ni_link_bwd_fire;

  // ------------------------------------------------------------------------------------------
  // Reset synchronizer of the NoC domain. The configuration domain's is in ori_noc_cfg; the
  // endpoint domains have no logic outside their clock crossings, which synchronize their
  // resets themselves.
  // ------------------------------------------------------------------------------------------
  ori_rst_sync u_rst_sync_noc (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (rst_noc_n)
  );

  // ------------------------------------------------------------------------------------------
  // Register unit: APB4 crossing, register block and status-chain master
  // ------------------------------------------------------------------------------------------
  ori_noc_cfg #(
      .Cfg      (Cfg),
      .AddrW    (ApbAddrW),
      .DataW    (ApbDataW),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_cfg_unit (
      .clk_cfg_i         (clk_cfg_i),
      .rst_cfg_ni        (rst_cfg_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .clk_noc_i         (clk_noc_i),
      .rst_noc_ni        (rst_noc_n),
      .scan_mode_i       (scan_mode_i),
      .chain_o           (chain[0]),
      .chain_i           (chain[NumRouters]),
      .summary_i         (err_sum[NumRouters]),
      .clkgate_en_o      (clkgate_en),
      .cnt_ctrl_o        (cnt_ctrl),
      .quiesce_req_o     (quiesce_req),
      .quiesce_ack_i     (quiesce_ack),
      .timeout_tick_o    (timeout_tick),
      .timeout_limit_o   (timeout_limit),
      .si_timeout_limit_o(si_timeout_limit),
      .irq_error_o       (irq_error_o),
      .irq_timeout_o     (irq_timeout_o)
  );

  // The register block has a quiesce bit per endpoint of the largest fabric.
  logic unused_quiesce_req;
  assign unused_quiesce_req = ^quiesce_req[ori_pkg::MaxRouters-1:NumEp];

  always_comb begin : quiesce_ack_map
    quiesce_ack = '0;
    for (int unsigned e = 0; e < NumEp; e++) begin
      quiesce_ack[e] = ni_stat[e].quiesce_ack;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Router nodes, in router order on the status chain and the summary chain (from zero at
  // router 0 to the register unit), and the links between them.
  // ------------------------------------------------------------------------------------------
  assign err_sum[0] = '0;

  for (genvar r = 0; r < NumRouters; r++) begin : g_router
    localparam ori_pkg::ep_e Kind = Cfg.ep[r];
    localparam bit RouterHasNi = (Kind != ori_pkg::EpNone);
    localparam int unsigned Ep = ep_index(r);

    ori_pkg::err_evt_t   node_ni_hdr_err;
    ori_pkg::err_evt_t   node_ni_pl_err;
    ori_pkg::ni_evt_t    node_ni_evt;
    ori_pkg::inj_t       node_ni_inj;
    logic                node_ni_inj_fire;
    ori_pkg::ni_perf_t   node_ni_perf;
    ori_pkg::mi_perf_t   node_mi_perf;
    ori_pkg::ni_stat_t   node_ni_stat;
    logic                node_fence_clear;
    ori_pkg::node_req_t  node_mi_req;
    ori_pkg::node_rsp_t  node_mi_rsp;
    ori_pkg::link_evt_t  node_ni_link_rx_evt;
    ori_pkg::link_evt_t  node_ni_link_tx_evt;
    ori_pkg::link_perf_t node_ni_link_perf;
    ori_pkg::link_inj_t  node_ni_link_inj;
    logic                node_ni_link_fwd_fire;
    logic                node_ni_link_bwd_fire;

    // Local port: the endpoint's links, or tied off where the router has no endpoint.
    if (RouterHasNi) begin : g_local
      `ORI_ASSERT_INIT(EpRouterAgrees, ori_pkg::ep_router(Cfg, Ep) == r)
      assign rtr_in_fwd[r][ori_pkg::PortLocal]  = ep_inj_fwd[Ep];
      assign rtr_out_bwd[r][ori_pkg::PortLocal] = ep_ej_bwd[Ep];
      assign ep_inj_bwd[Ep]                     = rtr_in_bwd[r][ori_pkg::PortLocal];
      assign ep_ej_fwd[Ep]                      = rtr_out_fwd[r][ori_pkg::PortLocal];

      assign node_ni_hdr_err                    = ni_hdr_err[Ep];
      assign node_ni_pl_err                     = ni_pl_err[Ep];
      assign node_ni_evt                        = ni_evt[Ep];
      assign ni_inj[Ep]                         = node_ni_inj;
      assign node_ni_inj_fire                   = ni_inj_fire[Ep];
      assign node_ni_perf                       = ni_perf[Ep];
      assign node_mi_perf                       = mi_perf[Ep];
      assign node_ni_stat                       = ni_stat[Ep];
      assign ni_fence_clear[Ep]                 = node_fence_clear;
      assign mi_node_req[Ep]                    = node_mi_req;
      assign node_mi_rsp                        = mi_node_rsp[Ep];
      assign node_ni_link_rx_evt                = ni_link_rx_evt[Ep];
      assign node_ni_link_tx_evt                = ni_link_tx_evt[Ep];
      assign node_ni_link_perf                  = ni_link_perf[Ep];
      assign ni_link_inj[Ep]                    = node_ni_link_inj;
      assign node_ni_link_fwd_fire              = ni_link_fwd_fire[Ep];
      assign node_ni_link_bwd_fire              = ni_link_bwd_fire[Ep];
    end else begin : g_no_local
      assign rtr_in_fwd[r][ori_pkg::PortLocal]  = '0;
      assign rtr_out_bwd[r][ori_pkg::PortLocal] = '0;
      // The error-log node answers err itself for offsets 0x000 - 0x1FF without an MI, and
      // the counter node reads zero for an absent NI.
      assign node_ni_hdr_err                    = '0;
      assign node_ni_pl_err                     = '0;
      assign node_ni_evt                        = '0;
      assign node_ni_inj_fire                   = 1'b0;
      assign node_ni_perf                       = '0;
      assign node_mi_perf                       = '0;
      assign node_ni_stat                       = '0;
      assign node_mi_rsp                        = '0;
      assign node_ni_link_rx_evt                = '0;
      assign node_ni_link_tx_evt                = '0;
      assign node_ni_link_perf                  = '0;
      assign node_ni_link_fwd_fire              = 1'b0;
      assign node_ni_link_bwd_fire              = 1'b0;
      // An absent port's outputs are zero by the router specification.
      logic unused_no_local;
      assign unused_no_local = ^{node_ni_inj, node_fence_clear, node_mi_req, node_ni_link_inj,
                                 rtr_out_fwd[r][ori_pkg::PortLocal],
                                 rtr_in_bwd[r][ori_pkg::PortLocal]};
    end

    // Router ports: joined to the facing port of the neighbour, or tied off.
    for (genvar p = 1; p < NumPorts; p++) begin : g_port
      localparam int Nbr = ori_pkg::neighbor(Cfg, r, ori_pkg::port_e'(p));
      if (Nbr >= 0) begin : g_link
        localparam ori_pkg::port_e Facing = ori_pkg::neighbor_port(Cfg, r, ori_pkg::port_e'(p));
        // The facing port must lead back to this router, or the two links would not pair.
        `ORI_ASSERT_INIT(LinkPairs, ori_pkg::neighbor(Cfg, Nbr, Facing) == int'(r))
        assign rtr_in_fwd[r][p]  = rtr_out_fwd[Nbr][Facing];
        assign rtr_out_bwd[r][p] = rtr_in_bwd[Nbr][Facing];
      end else begin : g_no_link
        assign rtr_in_fwd[r][p]  = '0;
        assign rtr_out_bwd[r][p] = '0;
        logic unused_port;
        assign unused_port = (^rtr_out_fwd[r][p]) ^ (^rtr_in_bwd[r][p]);
      end
    end

    ori_noc_router_node #(
        .Cfg       (Cfg),
        .PortEn    (ori_pkg::port_en(Cfg, r)),
        .Kind      (Kind),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_router_node (
        .clk_i                 (clk_noc_i),
        .rst_ni                (rst_noc_n),
        .strap_i               (ori_strap_pkg::router_strap(Cfg, r)),
        .in_fwd_i              (rtr_in_fwd[r]),
        .in_bwd_o              (rtr_in_bwd[r]),
        .out_fwd_o             (rtr_out_fwd[r]),
        .out_bwd_i             (rtr_out_bwd[r]),
        .chain_i               (chain[r]),
        .chain_o               (chain[r+1]),
        .summary_i             (err_sum[r]),
        .summary_o             (err_sum[r+1]),
        .cnt_ctrl_i            (cnt_ctrl),
        .clkgate_en_i          (clkgate_en),
        .scan_mode_i           (scan_mode_i),
        .scan_en_i             (scan_en_i),
        .ni_hdr_err_i          (node_ni_hdr_err),
        .ni_pl_err_i           (node_ni_pl_err),
        .ni_evt_i              (node_ni_evt),
        .ni_inj_o              (node_ni_inj),
        .ni_inj_fire_i         (node_ni_inj_fire),
        .ni_perf_i             (node_ni_perf),
        .mi_perf_i             (node_mi_perf),
        .ni_stat_i             (node_ni_stat),
        .ni_fence_clear_o      (node_fence_clear),
        .mi_req_o              (node_mi_req),
        .mi_rsp_i              (node_mi_rsp),
        .ni_link_rx_evt_i      (node_ni_link_rx_evt),
        .ni_link_tx_evt_i      (node_ni_link_tx_evt),
        .ni_link_perf_i        (node_ni_link_perf),
        .ni_link_inj_o         (node_ni_link_inj),
        .ni_link_inj_fwd_fire_i(node_ni_link_fwd_fire),
        .ni_link_inj_bwd_fire_i(node_ni_link_bwd_fire)
    );
  end

  // ------------------------------------------------------------------------------------------
  // Endpoints: clock crossing, and the network interface with its flit port and clock gate
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    localparam ori_pkg::ep_e Kind = Cfg.ep[Router];
    localparam bit IsMi = ori_pkg::is_mi(Kind);
    localparam bit Lite = (Kind == ori_pkg::EpMiAxiLite) || (Kind == ori_pkg::EpSiAxiLite);
    localparam int unsigned Mi = IsMi ? mi_index(Router) : 0;
    localparam int unsigned Si = IsMi ? 0 : si_index(Router);

    // AXI4 in the NoC clock between the crossing and the NI (MI: requests in; SI: out)
    axi_req_t noc_req_to_ni;
    axi_rsp_t noc_rsp_from_ni;
    axi_req_t noc_req_from_ni;
    axi_rsp_t noc_rsp_to_ni;
    // Quiesce between the crossing and the NI
    logic     ni_qreq;
    logic     ni_qack;

    if (IsMi) begin : g_mi
      ori_axi_cdc #(
          .Cfg        (Cfg),
          .EpIsManager(1'b1),
          .Lite       (Lite),
          .aw_chan_t  (cdc_axi_aw_chan_t),
          .w_chan_t   (cdc_axi_w_chan_t),
          .b_chan_t   (cdc_axi_b_chan_t),
          .ar_chan_t  (cdc_axi_ar_chan_t),
          .r_chan_t   (cdc_axi_r_chan_t),
          .axi_req_t  (axi_req_t),
          .axi_rsp_t  (axi_rsp_t)
      ) u_axi_cdc (
          .ep_clk_i     (clk_ep_i[e]),
          .ep_rst_ni    (rst_ep_ni[e]),
          .noc_clk_i    (clk_noc_i),
          .noc_rst_ni   (rst_noc_ni),
          .scan_mode_i  (scan_mode_i),
          .ep_qreq_i    (qreq_i[e]),
          .ep_qack_o    (qack_o[e]),
          .noc_qreq_i   (quiesce_req[e]),
          .noc_qreq_o   (ni_qreq),
          .noc_qack_i   (ni_qack),
          .axi_mgr_req_i(mi_req_i[Mi]),
          .axi_mgr_rsp_o(mi_rsp_o[Mi]),
          .axi_sub_req_o(noc_req_to_ni),
          .axi_sub_rsp_i(noc_rsp_from_ni)
      );

      assign noc_rsp_to_ni = '0;
      logic unused_mi;
      assign unused_mi = ^noc_req_from_ni;
    end else begin : g_si
      ori_axi_cdc #(
          .Cfg        (Cfg),
          .EpIsManager(1'b0),
          .aw_chan_t  (cdc_axi_aw_chan_t),
          .w_chan_t   (cdc_axi_w_chan_t),
          .b_chan_t   (cdc_axi_b_chan_t),
          .ar_chan_t  (cdc_axi_ar_chan_t),
          .r_chan_t   (cdc_axi_r_chan_t),
          .axi_req_t  (axi_req_t),
          .axi_rsp_t  (axi_rsp_t)
      ) u_axi_cdc (
          .ep_clk_i     (clk_ep_i[e]),
          .ep_rst_ni    (rst_ep_ni[e]),
          .noc_clk_i    (clk_noc_i),
          .noc_rst_ni   (rst_noc_ni),
          .scan_mode_i  (scan_mode_i),
          .ep_qreq_i    (qreq_i[e]),
          .ep_qack_o    (qack_o[e]),
          .noc_qreq_i   (quiesce_req[e]),
          .noc_qreq_o   (ni_qreq),
          .noc_qack_i   (ni_qack),
          .axi_mgr_req_i(noc_req_from_ni),
          .axi_mgr_rsp_o(noc_rsp_to_ni),
          .axi_sub_req_o(si_req_o[Si]),
          .axi_sub_rsp_i(si_rsp_i[Si])
      );

      assign noc_req_to_ni = '0;
      logic unused_si;
      assign unused_si = ^noc_rsp_from_ni;
    end

    ori_noc_ni #(
        .Cfg       (Cfg),
        .Kind      (Kind),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t),
        .ni_flit_t (ni_flit_t),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t)
    ) u_ni (
        .clk_i              (clk_noc_i),
        .rst_ni             (rst_noc_n),
        .node_i             (ori_strap_pkg::router_strap(Cfg, Router).node),
        .axi_req_i          (noc_req_to_ni),
        .axi_rsp_o          (noc_rsp_from_ni),
        .axi_req_o          (noc_req_from_ni),
        .axi_rsp_i          (noc_rsp_to_ni),
        .qreq_i             (ni_qreq),
        .qack_o             (ni_qack),
        .inj_fwd_o          (ep_inj_fwd[e]),
        .inj_bwd_i          (ep_inj_bwd[e]),
        .ej_fwd_i           (ep_ej_fwd[e]),
        .ej_bwd_o           (ep_ej_bwd[e]),
        .mi_node_req_i      (mi_node_req[e]),
        .mi_node_rsp_o      (mi_node_rsp[e]),
        .timeout_tick_i     (timeout_tick),
        .timeout_limit_i    (timeout_limit),
        .sub_timeout_limit_i(si_timeout_limit),
        .hdr_err_o          (ni_hdr_err[e]),
        .pl_err_o           (ni_pl_err[e]),
        .evt_o              (ni_evt[e]),
        .inj_i              (ni_inj[e]),
        .inj_fire_o         (ni_inj_fire[e]),
        .ni_perf_o          (ni_perf[e]),
        .mi_perf_o          (mi_perf[e]),
        .stat_o             (ni_stat[e]),
        .fence_clear_i      (ni_fence_clear[e]),
        .clkgate_en_i       (clkgate_en),
        .scan_mode_i        (scan_mode_i),
        .scan_en_i          (scan_en_i),
        .link_rx_evt_o      (ni_link_rx_evt[e]),
        .link_tx_evt_o      (ni_link_tx_evt[e]),
        .link_perf_o        (ni_link_perf[e]),
        .link_inj_i         (ni_link_inj[e]),
        .link_inj_fwd_fire_o(ni_link_fwd_fire[e]),
        .link_inj_bwd_fire_o(ni_link_bwd_fire[e])
    );
  end

endmodule
