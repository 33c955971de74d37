// ori_noc: the Oriole-NoC fabric of one configuration (integration guide, "Top level").
// Per endpoint e at router ori_pkg::ep_router(Cfg, e): ori_axi_cdc between clk_ep_i[e] and the
// NoC clock, ori_ni_mi or ori_ni_si (Lite from Cfg.ep) and ori_ni_flit_port on the router's
// Local port. ori_network holds the routers and links. The APB4 port crosses into the NoC
// clock through ori_apb_cdc to ori_cfg (global registers, status-chain master); the chain runs
// from ori_cfg through one ori_chain_stop and one ori_err_log per router, 0 to N-1, and back;
// the log node counts and captures the router's and NI's error events, drives their error
// injection and passes the MI's address regions on. The summary chain ends at ori_cfg.
// Resets: rst_noc_ni and rst_cfg_ni are synchronized here (ori_rst_sync); the endpoint resets
// and rst_noc_ni are synchronized into both domains of each ori_axi_cdc inside it.
// scan_mode_i makes every reset synchronizer pass its pin reset.
// Latency and handshakes: none of its own; AXI4 valid/ready at the endpoint ports, APB4 at
// the configuration port, credit flow control inside (units' documents).
// The timeout timebase is registered once per endpoint before it fans out into the NI. CTRL
// fields that no unit consumes yet are named rel_*.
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
    // Level interrupts (NoC clock domain, register outputs)
    output logic                 irq_error_o,
    output logic                 irq_timeout_o,
    // Test
    input  logic                 scan_mode_i
);

  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam int unsigned NumClasses = ori_pkg::NumClasses;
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
  logic                                                     rst_noc_n;
  logic                                                     rst_cfg_n;
  // APB4 in the NoC clock, between ori_apb_cdc and ori_cfg
  apb_req_t                                                 apb_noc_req;
  apb_rsp_t                                                 apb_noc_rsp;
  // Status chain: word r enters the stop of router r; word NumRouters returns to ori_cfg
  ori_pkg::chain_t    [         NumRouters:0]               chain;
  // Node register ports of the routers and of the MIs
  ori_pkg::node_req_t [       NumRouters-1:0]               router_node_req;
  ori_pkg::node_rsp_t [       NumRouters-1:0]               router_node_rsp;
  ori_pkg::node_req_t [            NumMi-1:0]               mi_node_req;
  ori_pkg::node_rsp_t [            NumMi-1:0]               mi_node_rsp;
  // Endpoint links between the NI flit ports and the routers' Local ports
  link_fwd_t          [            NumEp-1:0]               ep_inj_fwd;  // NI to router
  link_bwd_t          [            NumEp-1:0]               ep_inj_bwd;
  link_fwd_t          [            NumEp-1:0]               ep_ej_fwd;  // router to NI
  link_bwd_t          [            NumEp-1:0]               ep_ej_bwd;

  // Timeout timebase of the NIs: a one-cycle tick every TIMEOUT_PRESCALE + 1 cycles and the
  // limit TIMEOUT_LIMIT in ticks, both registered in ori_cfg (AXI interface specification,
  // "Timeout"); quasi-static broadcast to every MI and SI.
  logic                                                     timeout_tick;
  logic               [ori_pkg::TimeoutW-1:0]               timeout_limit;

  // Error-log nodes: summary chain (word r enters the node of router r), error injection of
  // the router output ports and of the NI injection ports
  ori_rel_pkg::sum_t  [         NumRouters:0]               err_sum;
  ori_pkg::inj_t      [       NumRouters-1:0][NumPorts-1:0] router_inj;
  logic               [       NumRouters-1:0][NumPorts-1:0] router_inj_fire;
  ori_pkg::inj_t      [            NumEp-1:0]               ni_inj;
  logic               [            NumEp-1:0]               ni_inj_fire;

  // Error events toward the error-log nodes: router input ports, NI ejection ports and NI
  // events, per endpoint
  ori_pkg::err_evt_t  [       NumRouters-1:0][NumPorts-1:0] router_hdr_err;
  ori_pkg::err_evt_t  [       NumRouters-1:0][NumPorts-1:0] router_pl_err;
  ori_pkg::err_evt_t  [            NumEp-1:0]               ni_hdr_err;
  ori_pkg::err_evt_t  [            NumEp-1:0]               ni_pl_err;
  ori_pkg::ni_evt_t   [            NumEp-1:0]               ni_evt;

  // ------------------------------------------------------------------------------------------
  // CTRL fields that no unit consumes in this release: the router clock gates and the error
  // report gating arrive with the power hooks (known-issues list).
  // ------------------------------------------------------------------------------------------
  logic                                                     rel_ctrl_clkgate_en;
  logic                                                     rel_ctrl_err_report_en;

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
      .clk_i          (clk_noc_i),
      .rst_ni         (rst_noc_n),
      .apb_req_i      (apb_noc_req),
      .apb_rsp_o      (apb_noc_rsp),
      .chain_o        (chain[0]),
      .chain_i        (chain[NumRouters]),
      .clkgate_en_o   (rel_ctrl_clkgate_en),
      .err_report_en_o(rel_ctrl_err_report_en),
      .timeout_tick_o (timeout_tick),
      .timeout_limit_o(timeout_limit),
      .sum_error_i    (err_sum[NumRouters].error),
      .sum_timeout_i  (err_sum[NumRouters].timeout),
      .irq_error_o    (irq_error_o),
      .irq_timeout_o  (irq_timeout_o)
  );

  // ------------------------------------------------------------------------------------------
  // Status chain and error-log nodes: per router, in router order, one stop and one error-log
  // node. The stop sends offsets 0x000 - 0x3FF to the node, which keeps 0x200 - 0x3FF and
  // passes 0x000 - 0x1FF on to the MI, if the router has one. The summary chain runs through
  // the nodes in the same order, from zero at router 0 to ori_cfg.
  // ------------------------------------------------------------------------------------------
  assign err_sum[0] = '0;

  for (genvar r = 0; r < NumRouters; r++) begin : g_stop
    localparam bit RouterHasMi = ori_pkg::is_mi(Cfg.ep[r]);
    localparam bit RouterHasNi = (Cfg.ep[r] != ori_pkg::EpNone);

    ori_pkg::node_req_t log_req;
    ori_pkg::node_rsp_t log_rsp;
    ori_pkg::node_req_t log_mi_req;
    ori_pkg::node_rsp_t log_mi_rsp;
    ori_pkg::err_evt_t  log_ni_hdr_err;
    ori_pkg::err_evt_t  log_ni_pl_err;
    ori_pkg::ni_evt_t   log_ni_evt;
    ori_pkg::inj_t      log_ni_inj;
    logic               log_ni_inj_fire;

    ori_chain_stop #(
        .StopId   (r),
        .HasRouter(1'b1),
        .HasNi    (1'b1)
    ) u_chain_stop (
        .clk_i       (clk_noc_i),
        .rst_ni      (rst_noc_n),
        .chain_i     (chain[r]),
        .chain_o     (chain[r+1]),
        .router_req_o(router_node_req[r]),
        .router_rsp_i(router_node_rsp[r]),
        .ni_req_o    (log_req),
        .ni_rsp_i    (log_rsp)
    );

    ori_err_log #(
        .Cfg     (Cfg),
        .RouterId(r),
        .HasNi   (RouterHasNi),
        .HasMi   (RouterHasMi)
    ) u_err_log (
        .clk_i         (clk_noc_i),
        .rst_ni        (rst_noc_n),
        .rtr_hdr_err_i (router_hdr_err[r]),
        .rtr_pl_err_i  (router_pl_err[r]),
        .ni_hdr_err_i  (log_ni_hdr_err),
        .ni_pl_err_i   (log_ni_pl_err),
        .ni_evt_i      (log_ni_evt),
        .summary_i     (err_sum[r]),
        .summary_o     (err_sum[r+1]),
        .rtr_inj_o     (router_inj[r]),
        .rtr_inj_fire_i(router_inj_fire[r]),
        .ni_inj_o      (log_ni_inj),
        .ni_inj_fire_i (log_ni_inj_fire),
        .node_req_i    (log_req),
        .node_rsp_o    (log_rsp),
        .mi_req_o      (log_mi_req),
        .mi_rsp_i      (log_mi_rsp)
    );

    if (RouterHasNi) begin : g_ni_events
      localparam int unsigned Ep = ep_index(r);
      assign log_ni_hdr_err  = ni_hdr_err[Ep];
      assign log_ni_pl_err   = ni_pl_err[Ep];
      assign log_ni_evt      = ni_evt[Ep];
      assign ni_inj[Ep]      = log_ni_inj;
      assign log_ni_inj_fire = ni_inj_fire[Ep];
    end else begin : g_no_ni_events
      assign log_ni_hdr_err  = '0;
      assign log_ni_pl_err   = '0;
      assign log_ni_evt      = '0;
      assign log_ni_inj_fire = 1'b0;
      logic unused_ni_inj;
      assign unused_ni_inj = ^log_ni_inj;
    end

    if (RouterHasMi) begin : g_mi_regs
      localparam int unsigned Mi = mi_index(r);
      assign mi_node_req[Mi] = log_mi_req;
      assign log_mi_rsp      = mi_node_rsp[Mi];
    end else begin : g_no_mi_regs
      // The node answers err itself for offsets 0x000 - 0x1FF and never raises this request.
      assign log_mi_rsp = '0;
      logic unused_mi_req;
      assign unused_mi_req = ^log_mi_req;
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
      .clk_i     (clk_noc_i),
      .rst_ni    (rst_noc_n),
      .ep_fwd_i  (ep_inj_fwd),
      .ep_bwd_o  (ep_inj_bwd),
      .ep_fwd_o  (ep_ej_fwd),
      .ep_bwd_i  (ep_ej_bwd),
      .node_req_i(router_node_req),
      .node_rsp_o(router_node_rsp),
      .hdr_err_o (router_hdr_err),
      .pl_err_o  (router_pl_err),
      .inj_i     (router_inj),
      .inj_fire_o(router_inj_fire)
  );

  // ------------------------------------------------------------------------------------------
  // Endpoints: clock crossing, network interface and NI flit port
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    localparam ori_pkg::ep_e Kind = Cfg.ep[Router];

    // Timeout timebase, registered here so that the one-cycle tick and the quasi-static limit
    // reach each NI from a local flop instead of one flop fanning out across the die; every NI
    // sees the tick one cycle later, which moves no timeout by more than a cycle.
    logic                         ep_tick_q;
    logic [ori_pkg::TimeoutW-1:0] ep_limit_q;

    always_ff @(posedge clk_noc_i or negedge rst_noc_n) begin : timebase_reg
      if (!rst_noc_n) begin
        ep_tick_q  <= 1'b0;
        ep_limit_q <= '0;
      end else begin
        ep_tick_q  <= timeout_tick;
        ep_limit_q <= timeout_limit;
      end
    end
    localparam bit Lite = (Kind == ori_pkg::EpMiAxiLite) || (Kind == ori_pkg::EpSiAxiLite);

    // AXI4 in the NoC clock, between the clock crossing and the network interface
    axi_req_t                  noc_axi_req;
    axi_rsp_t                  noc_axi_rsp;
    // Class channels between the network interface and its flit port
    logic     [NumClasses-1:0] inj_valid;
    logic     [NumClasses-1:0] inj_ready;
    ni_flit_t [NumClasses-1:0] inj_flit;
    logic     [NumClasses-1:0] ej_valid;
    logic     [NumClasses-1:0] ej_ready;
    ni_flit_t [NumClasses-1:0] ej_flit;

    if (ori_pkg::is_mi(Kind)) begin : g_mi
      localparam int unsigned Mi = mi_index(Router);

      ori_axi_cdc #(
          .Cfg        (Cfg),
          .EpIsManager(1'b1),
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
          .axi_mgr_req_i(mi_req_i[Mi]),
          .axi_mgr_rsp_o(mi_rsp_o[Mi]),
          .axi_sub_req_o(noc_axi_req),
          .axi_sub_rsp_i(noc_axi_rsp)
      );

      ori_ni_mi #(
          .Cfg      (Cfg),
          .NodeId   (Router),
          .Lite     (Lite),
          .axi_req_t(axi_req_t),
          .axi_rsp_t(axi_rsp_t),
          .ni_flit_t(ni_flit_t)
      ) u_ni_mi (
          .clk_i          (clk_noc_i),
          .rst_ni         (rst_noc_n),
          .axi_req_i      (noc_axi_req),
          .axi_rsp_o      (noc_axi_rsp),
          .inj_valid_o    (inj_valid),
          .inj_ready_i    (inj_ready),
          .inj_flit_o     (inj_flit),
          .ej_valid_i     (ej_valid),
          .ej_ready_o     (ej_ready),
          .ej_flit_i      (ej_flit),
          .node_req_i     (mi_node_req[Mi]),
          .node_rsp_o     (mi_node_rsp[Mi]),
          .timeout_tick_i (ep_tick_q),
          .timeout_limit_i(ep_limit_q),
          .evt_o          (ni_evt[e])
      );
    end else begin : g_si
      localparam int unsigned Si = si_index(Router);

      `ORI_ASSERT_INIT(EpIsSi, ori_pkg::is_si(Kind))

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
          .axi_mgr_req_i(noc_axi_req),
          .axi_mgr_rsp_o(noc_axi_rsp),
          .axi_sub_req_o(si_req_o[Si]),
          .axi_sub_rsp_i(si_rsp_i[Si])
      );

      ori_ni_si #(
          .Cfg      (Cfg),
          .NodeId   (Router),
          .Lite     (Lite),
          .axi_req_t(axi_req_t),
          .axi_rsp_t(axi_rsp_t),
          .ni_flit_t(ni_flit_t)
      ) u_ni_si (
          .clk_i          (clk_noc_i),
          .rst_ni         (rst_noc_n),
          .axi_req_o      (noc_axi_req),
          .axi_rsp_i      (noc_axi_rsp),
          .inj_valid_o    (inj_valid),
          .inj_ready_i    (inj_ready),
          .inj_flit_o     (inj_flit),
          .ej_valid_i     (ej_valid),
          .ej_ready_o     (ej_ready),
          .ej_flit_i      (ej_flit),
          .timeout_tick_i (ep_tick_q),
          .timeout_limit_i(ep_limit_q),
          .evt_o          (ni_evt[e])
      );
    end

    ori_ni_flit_port #(
        .Cfg       (Cfg),
        .NodeId    (Router),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t),
        .ni_flit_t (ni_flit_t)
    ) u_flit_port (
        .clk_i      (clk_noc_i),
        .rst_ni     (rst_noc_n),
        .inj_valid_i(inj_valid),
        .inj_ready_o(inj_ready),
        .inj_flit_i (inj_flit),
        .ej_valid_o (ej_valid),
        .ej_ready_i (ej_ready),
        .ej_flit_o  (ej_flit),
        .out_fwd_o  (ep_inj_fwd[e]),
        .out_bwd_i  (ep_inj_bwd[e]),
        .in_fwd_i   (ep_ej_fwd[e]),
        .in_bwd_o   (ep_ej_bwd[e]),
        .hdr_err_o  (ni_hdr_err[e]),
        .pl_err_o   (ni_pl_err[e]),
        .inj_i      (ni_inj[e]),
        .inj_fire_o (ni_inj_fire[e])
    );
  end

endmodule
