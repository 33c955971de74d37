// ori_noc: the Oriole-NoC fabric of one configuration (integration guide, "Top level").
// ori_cfg (register block, status-chain master, interrupts) behind ori_apb_cdc; ori_network
// (routers and links, each router with its own clock gate); per router position one
// ori_noc_node (chain stop, error-log node, counter node) on the status chain 0 .. N-1; per
// endpoint e at router ori_pkg::ep_router(Cfg, e) one ori_noc_ep (clock crossing, MI or SI,
// NI flit port, NI clock gate) on the router's Local port.
// Resets: rst_noc_ni and rst_cfg_ni are synchronized here (ori_rst_sync); the endpoint resets
// and rst_noc_ni are synchronized into both domains of each crossing inside it. scan_mode_i
// makes every reset synchronizer pass its pin reset and turns every clock gate on, as does
// scan_en_i for the gates.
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
  // Synchronized resets of the NoC and configuration domains
  logic                                                        rst_noc_n;
  logic                                                        rst_cfg_n;
  // APB4 in the NoC clock, between ori_apb_cdc and ori_cfg
  apb_req_t                                                    apb_noc_req;
  apb_rsp_t                                                    apb_noc_rsp;
  // Status chain: word r enters the stop of router r; word NumRouters returns to ori_cfg
  ori_pkg::chain_t     [           NumRouters:0]               chain;
  // Summary chain of the error-log nodes, the same order
  ori_rel_pkg::sum_t   [           NumRouters:0]               err_sum;
  // Node register ports of the routers and of the MIs
  ori_pkg::node_req_t  [         NumRouters-1:0]               router_node_req;
  ori_pkg::node_rsp_t  [         NumRouters-1:0]               router_node_rsp;
  ori_pkg::node_req_t  [              NumEp-1:0]               mi_node_req;
  ori_pkg::node_rsp_t  [              NumEp-1:0]               mi_node_rsp;
  // Endpoint links between the NI flit ports and the routers' Local ports
  link_fwd_t           [              NumEp-1:0]               ep_inj_fwd;  // NI to router
  link_bwd_t           [              NumEp-1:0]               ep_inj_bwd;
  link_fwd_t           [              NumEp-1:0]               ep_ej_fwd;  // router to NI
  link_bwd_t           [              NumEp-1:0]               ep_ej_bwd;
  // Control from the register block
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
  // Router events, injection and counters, per router and port
  ori_pkg::err_evt_t   [         NumRouters-1:0][NumPorts-1:0] router_hdr_err;
  ori_pkg::err_evt_t   [         NumRouters-1:0][NumPorts-1:0] router_pl_err;
  ori_pkg::inj_t       [         NumRouters-1:0][NumPorts-1:0] router_inj;
  logic                [         NumRouters-1:0][NumPorts-1:0] router_inj_fire;
  ori_pkg::port_perf_t [         NumRouters-1:0][NumPorts-1:0] router_perf;
  logic                [         NumRouters-1:0]               router_gated;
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
  // Link layer (link document): injection tied to zero and events not yet read; they reach
  // the status nodes when those take them.
  ori_pkg::link_evt_t  [         NumRouters-1:0][NumPorts-1:0] router_link_rx_evt;
  ori_pkg::link_evt_t  [         NumRouters-1:0][NumPorts-1:0] router_link_tx_evt;
  ori_pkg::link_perf_t [         NumRouters-1:0][NumPorts-1:0] router_link_perf;
  logic                [         NumRouters-1:0][NumPorts-1:0] router_link_fwd_fire;
  logic                [         NumRouters-1:0][NumPorts-1:0] router_link_bwd_fire;
  ori_pkg::link_evt_t  [              NumEp-1:0]               ni_link_rx_evt;
  ori_pkg::link_evt_t  [              NumEp-1:0]               ni_link_tx_evt;
  ori_pkg::link_perf_t [              NumEp-1:0]               ni_link_perf;
  logic                [              NumEp-1:0]               ni_link_fwd_fire;
  logic                [              NumEp-1:0]               ni_link_bwd_fire;
  logic                                                        unused_link;

  assign unused_link = ^{router_link_rx_evt, router_link_tx_evt, router_link_perf,
                         router_link_fwd_fire, router_link_bwd_fire, ni_link_rx_evt,
                         ni_link_tx_evt, ni_link_perf, ni_link_fwd_fire, ni_link_bwd_fire};

  // ------------------------------------------------------------------------------------------
  // Reset synchronizers of the NoC and configuration domains. The endpoint domains have no
  // logic outside their clock crossings, which synchronize their resets themselves.
  // ------------------------------------------------------------------------------------------
  ori_rst_sync u_rst_sync_noc (
      .clk_i      (clk_noc_i),
      .rst_ni     (rst_noc_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (rst_noc_n)
  );

  ori_rst_sync u_rst_sync_cfg (
      .clk_i      (clk_cfg_i),
      .rst_ni     (rst_cfg_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (rst_cfg_n)
  );

  // ------------------------------------------------------------------------------------------
  // Configuration: APB4 crossing, register block and status-chain master
  // ------------------------------------------------------------------------------------------
  ori_apb_cdc #(
      .AddrW    (ApbAddrW),
      .DataW    (ApbDataW),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_cdc (
      .cfg_clk_i    (clk_cfg_i),
      .cfg_rst_ni   (rst_cfg_n),
      .apb_cfg_req_i(apb_req_i),
      .apb_cfg_rsp_o(apb_rsp_o),
      .noc_clk_i    (clk_noc_i),
      .noc_rst_ni   (rst_noc_n),
      .apb_noc_req_o(apb_noc_req),
      .apb_noc_rsp_i(apb_noc_rsp)
  );

  ori_cfg #(
      .Cfg      (Cfg),
      .AddrW    (ApbAddrW),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_cfg (
      .clk_i             (clk_noc_i),
      .rst_ni            (rst_noc_n),
      .apb_req_i         (apb_noc_req),
      .apb_rsp_o         (apb_noc_rsp),
      .chain_o           (chain[0]),
      .chain_i           (chain[NumRouters]),
      .clkgate_en_o      (clkgate_en),
      .cnt_ctrl_o        (cnt_ctrl),
      .quiesce_req_o     (quiesce_req),
      .quiesce_ack_i     (quiesce_ack),
      .timeout_tick_o    (timeout_tick),
      .timeout_limit_o   (timeout_limit),
      .si_timeout_limit_o(si_timeout_limit),
      .sum_error_i       (err_sum[NumRouters].error),
      .sum_timeout_i     (err_sum[NumRouters].timeout),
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
  // Status nodes: per router, in router order, one chain stop, error-log node and counter node
  // (ori_noc_node). The summary chain runs through them in the same order, from zero at router
  // 0 to ori_cfg.
  // ------------------------------------------------------------------------------------------
  assign err_sum[0] = '0;

  for (genvar r = 0; r < NumRouters; r++) begin : g_node
    localparam bit RouterHasNi = (Cfg.ep[r] != ori_pkg::EpNone);
    localparam int unsigned Ep = ep_index(r);

    ori_pkg::err_evt_t  node_ni_hdr_err;
    ori_pkg::err_evt_t  node_ni_pl_err;
    ori_pkg::ni_evt_t   node_ni_evt;
    ori_pkg::inj_t      node_ni_inj;
    logic               node_ni_inj_fire;
    ori_pkg::ni_perf_t  node_ni_perf;
    ori_pkg::mi_perf_t  node_mi_perf;
    ori_pkg::ni_stat_t  node_ni_stat;
    logic               node_fence_clear;
    ori_pkg::node_req_t node_mi_req;
    ori_pkg::node_rsp_t node_mi_rsp;

    ori_noc_node #(
        .Cfg     (Cfg),
        .RouterId(r)
    ) u_node (
        .clk_i           (clk_noc_i),
        .rst_ni          (rst_noc_n),
        .chain_i         (chain[r]),
        .chain_o         (chain[r+1]),
        .summary_i       (err_sum[r]),
        .summary_o       (err_sum[r+1]),
        .cnt_ctrl_i      (cnt_ctrl),
        .rtr_req_o       (router_node_req[r]),
        .rtr_rsp_i       (router_node_rsp[r]),
        .rtr_hdr_err_i   (router_hdr_err[r]),
        .rtr_pl_err_i    (router_pl_err[r]),
        .rtr_inj_o       (router_inj[r]),
        .rtr_inj_fire_i  (router_inj_fire[r]),
        .rtr_perf_i      (router_perf[r]),
        .rtr_gated_i     (router_gated[r]),
        .ni_hdr_err_i    (node_ni_hdr_err),
        .ni_pl_err_i     (node_ni_pl_err),
        .ni_evt_i        (node_ni_evt),
        .ni_inj_o        (node_ni_inj),
        .ni_inj_fire_i   (node_ni_inj_fire),
        .ni_perf_i       (node_ni_perf),
        .mi_perf_i       (node_mi_perf),
        .ni_stat_i       (node_ni_stat),
        .ni_fence_clear_o(node_fence_clear),
        .mi_req_o        (node_mi_req),
        .mi_rsp_i        (node_mi_rsp)
    );

    if (RouterHasNi) begin : g_ni
      assign node_ni_hdr_err    = ni_hdr_err[Ep];
      assign node_ni_pl_err     = ni_pl_err[Ep];
      assign node_ni_evt        = ni_evt[Ep];
      assign ni_inj[Ep]         = node_ni_inj;
      assign node_ni_inj_fire   = ni_inj_fire[Ep];
      assign node_ni_perf       = ni_perf[Ep];
      assign node_mi_perf       = mi_perf[Ep];
      assign node_ni_stat       = ni_stat[Ep];
      assign ni_fence_clear[Ep] = node_fence_clear;
      assign mi_node_req[Ep]    = node_mi_req;
      assign node_mi_rsp        = mi_node_rsp[Ep];
    end else begin : g_no_ni
      // The error-log node answers err itself for offsets 0x000 - 0x1FF without an MI, and
      // the counter node reads zero for an absent NI.
      assign node_ni_hdr_err  = '0;
      assign node_ni_pl_err   = '0;
      assign node_ni_evt      = '0;
      assign node_ni_inj_fire = 1'b0;
      assign node_ni_perf     = '0;
      assign node_mi_perf     = '0;
      assign node_ni_stat     = '0;
      assign node_mi_rsp      = '0;
      logic unused_no_ni;
      assign unused_no_ni = ^{node_ni_inj, node_fence_clear, node_mi_req};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Network
  // ------------------------------------------------------------------------------------------
  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t)
  ) u_network (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_n),
      .ep_fwd_i    (ep_inj_fwd),
      .ep_bwd_o    (ep_inj_bwd),
      .ep_fwd_o    (ep_ej_fwd),
      .ep_bwd_i    (ep_ej_bwd),
      .node_req_i  (router_node_req),
      .node_rsp_o  (router_node_rsp),
      .hdr_err_o   (router_hdr_err),
      .pl_err_o    (router_pl_err),
      .inj_i       (router_inj),
      .inj_fire_o  (router_inj_fire),
      .clkgate_en_i({NumRouters{clkgate_en}}),
      .scan_mode_i ({NumRouters{scan_mode_i}}),
      .scan_en_i   ({NumRouters{scan_en_i}}),
      .perf_o      (router_perf),
      .gated_o     (router_gated),

      .link_rx_evt_o      (router_link_rx_evt),
      .link_tx_evt_o      (router_link_tx_evt),
      .link_perf_o        (router_link_perf),
      .link_inj_i         ('0),
      .link_inj_fwd_fire_o(router_link_fwd_fire),
      .link_inj_bwd_fire_o(router_link_bwd_fire)
  );

  // ------------------------------------------------------------------------------------------
  // Endpoints: clock crossing, network interface, NI flit port and NI clock gate
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    localparam bit IsMi = ori_pkg::is_mi(Cfg.ep[Router]);
    localparam int unsigned Mi = IsMi ? mi_index(Router) : 0;
    localparam int unsigned Si = IsMi ? 0 : si_index(Router);

    axi_req_t ep_mgr_req;
    axi_rsp_t ep_mgr_rsp;
    axi_req_t ep_sub_req;
    axi_rsp_t ep_sub_rsp;

    if (IsMi) begin : g_mi_port
      assign ep_mgr_req   = mi_req_i[Mi];
      assign mi_rsp_o[Mi] = ep_mgr_rsp;
      assign ep_sub_rsp   = '0;
      logic unused_sub;
      assign unused_sub = ^ep_sub_req;
    end else begin : g_si_port
      assign ep_mgr_req   = '0;
      assign si_req_o[Si] = ep_sub_req;
      assign ep_sub_rsp   = si_rsp_i[Si];
      logic unused_mgr;
      assign unused_mgr = ^ep_mgr_rsp;
    end

    ori_noc_ep #(
        .Cfg       (Cfg),
        .Router    (Router),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t),
        .ni_flit_t (ni_flit_t),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .aw_chan_t (cdc_axi_aw_chan_t),
        .w_chan_t  (cdc_axi_w_chan_t),
        .b_chan_t  (cdc_axi_b_chan_t),
        .ar_chan_t (cdc_axi_ar_chan_t),
        .r_chan_t  (cdc_axi_r_chan_t)
    ) u_ep (
        .clk_noc_i          (clk_noc_i),
        .rst_noc_ni         (rst_noc_ni),
        .rst_noc_n          (rst_noc_n),
        .clk_ep_i           (clk_ep_i[e]),
        .rst_ep_ni          (rst_ep_ni[e]),
        .mgr_req_i          (ep_mgr_req),
        .mgr_rsp_o          (ep_mgr_rsp),
        .sub_req_o          (ep_sub_req),
        .sub_rsp_i          (ep_sub_rsp),
        .qreq_i             (qreq_i[e]),
        .qack_o             (qack_o[e]),
        .reg_qreq_i         (quiesce_req[e]),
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
        .link_inj_i         ('0),
        .link_inj_fwd_fire_o(ni_link_fwd_fire[e]),
        .link_inj_bwd_fire_o(ni_link_bwd_fire[e])
    );
  end

endmodule
