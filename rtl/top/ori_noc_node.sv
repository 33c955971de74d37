// ori_noc_node: the status node of one router position of ori_noc (integration guide, "Top
// level"; register document, "Status chain"): its ori_chain_stop, the error-log node
// ori_err_log (offsets 0x000 - 0x3FF, passing 0x000 - 0x1FF on to the MI), the counter node
// ori_cnt_node (0x800 - 0xBFF) and, where the configuration has the link layer, the
// link-layer log ori_link_log (0xC00 - 0xFFF); the router itself takes 0x400 - 0x7FF. The
// counter control from ori_cfg is registered here once, so that every node sees enable,
// freeze and clear in the same cycle. Everything runs on the ungated NoC clock. The link
// inputs default to zero, so a position whose link wires are not connected is legal; without
// the link layer they are not read and the injection outputs are zero. PortEn (the router's
// port set) and Kind (the endpoint kind) are the shape of the position; its chain index and
// router index come on strap_i (ori_strap_pkg::router_strap), tied at the top.
// Latency and handshakes: one register per stop on the chain and on the summary chain; events
// are registered on entry by the nodes.
`include "ori_assert.svh"

module ori_noc_node #(
    parameter ori_pkg::cfg_t                         Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter logic          [ori_pkg::NumPorts-1:0] PortEn = '1,
    parameter ori_pkg::ep_e                          Kind   = ori_pkg::EpMiAxi4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Position straps (quasi-static; the node and chain fields are read here)
    input  ori_pkg::strap_t                             strap_i,
    // Status chain and summary chain
    input  ori_pkg::chain_t                             chain_i,
    output ori_pkg::chain_t                             chain_o,
    input  ori_rel_pkg::sum_t                           summary_i,
    output ori_rel_pkg::sum_t                           summary_o,
    // Counter control from ori_cfg
    input  ori_pkg::cnt_ctrl_t                          cnt_ctrl_i,
    // Router: node registers, error events, injection, counters
    output ori_pkg::node_req_t                          rtr_req_o,
    input  ori_pkg::node_rsp_t                          rtr_rsp_i,
    input  ori_pkg::err_evt_t   [ori_pkg::NumPorts-1:0] rtr_hdr_err_i,
    input  ori_pkg::err_evt_t   [ori_pkg::NumPorts-1:0] rtr_pl_err_i,
    output ori_pkg::inj_t       [ori_pkg::NumPorts-1:0] rtr_inj_o,
    input  logic                [ori_pkg::NumPorts-1:0] rtr_inj_fire_i,
    input  ori_pkg::port_perf_t [ori_pkg::NumPorts-1:0] rtr_perf_i,
    input  logic                                        rtr_gated_i,
    // Router link layer: receiver events per input port, sender events and counter events
    // per output port, control-wire injection and its fire pulses
    input  ori_pkg::link_evt_t  [ori_pkg::NumPorts-1:0] rtr_link_rx_evt_i = '0,
    input  ori_pkg::link_evt_t  [ori_pkg::NumPorts-1:0] rtr_link_tx_evt_i = '0,
    input  ori_pkg::link_perf_t [ori_pkg::NumPorts-1:0] rtr_link_perf_i = '0,
    output ori_pkg::link_inj_t  [ori_pkg::NumPorts-1:0] rtr_link_inj_o,
    input  logic                [ori_pkg::NumPorts-1:0] rtr_link_inj_fwd_fire_i = '0,
    input  logic                [ori_pkg::NumPorts-1:0] rtr_link_inj_bwd_fire_i = '0,
    // Network interface of this position (zero where there is none)
    input  ori_pkg::err_evt_t                           ni_hdr_err_i,
    input  ori_pkg::err_evt_t                           ni_pl_err_i,
    input  ori_pkg::ni_evt_t                            ni_evt_i,
    output ori_pkg::inj_t                               ni_inj_o,
    input  logic                                        ni_inj_fire_i,
    input  ori_pkg::ni_perf_t                           ni_perf_i,
    input  ori_pkg::mi_perf_t                           mi_perf_i,
    input  ori_pkg::ni_stat_t                           ni_stat_i,
    output logic                                        ni_fence_clear_o,
    // NI flit port link layer (rx: its ejection side, tx: its injection side)
    input  ori_pkg::link_evt_t                          ni_link_rx_evt_i = '0,
    input  ori_pkg::link_evt_t                          ni_link_tx_evt_i = '0,
    input  ori_pkg::link_perf_t                         ni_link_perf_i = '0,
    output ori_pkg::link_inj_t                          ni_link_inj_o,
    input  logic                                        ni_link_inj_fwd_fire_i = '0,
    input  logic                                        ni_link_inj_bwd_fire_i = '0,
    // MI node registers (address regions)
    output ori_pkg::node_req_t                          mi_req_o,
    input  ori_pkg::node_rsp_t                          mi_rsp_i
);

  localparam bit HasNi = (Kind != ori_pkg::EpNone);
  localparam bit HasMi = ori_pkg::is_mi(Kind);
  localparam bit HasSi = ori_pkg::is_si(Kind);
  localparam bit HasLink = Cfg.link_retry;

  `ORI_ASSERT_INIT(LocalIffNi, PortEn[ori_pkg::PortLocal] == HasNi)
  // The straps of a position: in range, and the chain visits the routers in index order.
  `ORI_ASSERT(StrapNodeInRange, 32'(strap_i.node) < ori_pkg::num_routers(Cfg), clk_i, rst_ni)
  `ORI_ASSERT(StrapChainIsNode, strap_i.chain == strap_i.node, clk_i, rst_ni)

  // The route-related straps are the router's.
  logic unused_strap;
  assign unused_strap = ^{strap_i.x, strap_i.y, strap_i.phase, strap_i.tbl};

  ori_pkg::node_req_t log_req;
  ori_pkg::node_rsp_t log_rsp;
  ori_pkg::node_req_t cnt_req;
  ori_pkg::node_rsp_t cnt_rsp;
  ori_pkg::node_req_t link_req;
  ori_pkg::node_rsp_t link_rsp;
  logic               link_flag;
  ori_pkg::cnt_ctrl_t cnt_ctrl_q;

  // Counter control, one register per node: equal delay from ori_cfg to every node.
  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_ctrl_reg
    if (!rst_ni) begin
      cnt_ctrl_q <= '0;
    end else begin
      cnt_ctrl_q <= cnt_ctrl_i;
    end
  end

  ori_chain_stop #(
      .HasRouter(1'b1),
      .HasNi    (1'b1),
      .HasCnt   (1'b1),
      .HasLink  (HasLink)
  ) u_chain_stop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stop_i      (strap_i.chain),
      .chain_i     (chain_i),
      .chain_o     (chain_o),
      .router_req_o(rtr_req_o),
      .router_rsp_i(rtr_rsp_i),
      .ni_req_o    (log_req),
      .ni_rsp_i    (log_rsp),
      .cnt_req_o   (cnt_req),
      .cnt_rsp_i   (cnt_rsp),
      .link_req_o  (link_req),
      .link_rsp_i  (link_rsp)
  );

  ori_err_log #(
      .Cfg      (Cfg),
      .RtrPortEn(PortEn),
      .HasNi    (HasNi),
      .HasMi    (HasMi)
  ) u_err_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (strap_i.node),
      .rtr_hdr_err_i (rtr_hdr_err_i),
      .rtr_pl_err_i  (rtr_pl_err_i),
      .ni_hdr_err_i  (ni_hdr_err_i),
      .ni_pl_err_i   (ni_pl_err_i),
      .ni_evt_i      (ni_evt_i),
      .summary_i     (summary_i),
      .summary_o     (summary_o),
      .link_flag_i   (link_flag),
      .rtr_inj_o     (rtr_inj_o),
      .rtr_inj_fire_i(rtr_inj_fire_i),
      .ni_inj_o      (ni_inj_o),
      .ni_inj_fire_i (ni_inj_fire_i),
      .node_req_i    (log_req),
      .node_rsp_o    (log_rsp),
      .mi_req_o      (mi_req_o),
      .mi_rsp_i      (mi_rsp_i)
  );

  ori_cnt_node #(
      .Cfg      (Cfg),
      .RtrPortEn(PortEn),
      .HasNi    (HasNi),
      .HasMi    (HasMi),
      .HasSi    (HasSi)
  ) u_cnt_node (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cnt_ctrl_i      (cnt_ctrl_q),
      .rtr_perf_i      (rtr_perf_i),
      .rtr_gated_i     (rtr_gated_i),
      .ni_perf_i       (ni_perf_i),
      .mi_perf_i       (mi_perf_i),
      .ni_stat_i       (ni_stat_i),
      .ni_fence_clear_o(ni_fence_clear_o),
      .node_req_i      (cnt_req),
      .node_rsp_o      (cnt_rsp)
  );

  // Link-layer log, only where the configuration has the link layer.
  if (HasLink) begin : g_link
    ori_link_log #(
        .Cfg      (Cfg),
        .RtrPortEn(PortEn),
        .HasNi    (HasNi)
    ) u_link_log (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .rtr_rx_evt_i      (rtr_link_rx_evt_i),
        .rtr_tx_evt_i      (rtr_link_tx_evt_i),
        .rtr_perf_i        (rtr_link_perf_i),
        .ni_rx_evt_i       (ni_link_rx_evt_i),
        .ni_tx_evt_i       (ni_link_tx_evt_i),
        .ni_perf_i         (ni_link_perf_i),
        .rtr_inj_o         (rtr_link_inj_o),
        .rtr_inj_fwd_fire_i(rtr_link_inj_fwd_fire_i),
        .rtr_inj_bwd_fire_i(rtr_link_inj_bwd_fire_i),
        .ni_inj_o          (ni_link_inj_o),
        .ni_inj_fwd_fire_i (ni_link_inj_fwd_fire_i),
        .ni_inj_bwd_fire_i (ni_link_inj_bwd_fire_i),
        .flag_o            (link_flag),
        .node_req_i        (link_req),
        .node_rsp_o        (link_rsp)
    );
  end else begin : g_no_link
    assign rtr_link_inj_o = '0;
    assign ni_link_inj_o  = '0;
    assign link_flag      = 1'b0;
    assign link_rsp       = '0;

    logic unused_link;
    assign unused_link = ^{rtr_link_rx_evt_i, rtr_link_tx_evt_i, rtr_link_perf_i,
                           rtr_link_inj_fwd_fire_i, rtr_link_inj_bwd_fire_i, ni_link_rx_evt_i,
                           ni_link_tx_evt_i, ni_link_perf_i, ni_link_inj_fwd_fire_i,
                           ni_link_inj_bwd_fire_i, link_req};
  end

endmodule
