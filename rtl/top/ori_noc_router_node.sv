// ori_noc_router_node: the router-node partition of ori_noc (integration guide, "Partitions"):
// one ori_router and its status node ori_noc_node (chain stop, error-log node, counter node
// and, with the link layer, the link-layer log), joined as the router and its node registers.
// Its boundary is registered on at least one side: link outputs and input credits are the
// router's link registers, chain and summary words leave from the node's registers, and every
// event, counter and NI-side input is registered on entry by the node (NI-side outputs leave
// from the error log's and counter node's registers).
// PortEn is the router's port set and Kind its endpoint kind (shape parameters); the position
// (node index, coordinates, chain index, route-table reset entries, input-port phase labels)
// arrives on strap_i, tied at the top from ori_strap_pkg::router_strap, so equal shapes share
// one module. The NI side is zero where Kind is EpNone.
// Latency and handshakes: those of ori_router and ori_noc_node; no logic of its own.
`include "ori_assert.svh"

module ori_noc_router_node #(
    parameter  ori_pkg::cfg_t                         Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  logic          [ori_pkg::NumPorts-1:0] PortEn     = '1,
    parameter  ori_pkg::ep_e                          Kind       = ori_pkg::EpMiAxi4,
    parameter  type                                   hdr_t      = logic,
    parameter  type                                   flit_t     = logic,
    parameter  type                                   link_fwd_t = logic,
    parameter  type                                   link_bwd_t = logic,
    localparam int unsigned                           NumPorts   = ori_pkg::NumPorts
) (
    // NoC clock (ungated) and its synchronized reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Position straps (quasi-static, tied at the top)
    input  ori_pkg::strap_t                    strap_i,
    // Router links, indexed by ori_pkg::port_e (absent ports: inputs ignored, outputs zero)
    input  link_fwd_t           [NumPorts-1:0] in_fwd_i,
    output link_bwd_t           [NumPorts-1:0] in_bwd_o,
    output link_fwd_t           [NumPorts-1:0] out_fwd_o,
    input  link_bwd_t           [NumPorts-1:0] out_bwd_i,
    // Status chain and summary chain
    input  ori_pkg::chain_t                    chain_i,
    output ori_pkg::chain_t                    chain_o,
    input  ori_rel_pkg::sum_t                  summary_i,
    output ori_rel_pkg::sum_t                  summary_o,
    // Counter control and clock-gate enable from the register unit; scan
    input  ori_pkg::cnt_ctrl_t                 cnt_ctrl_i,
    input  logic                               clkgate_en_i,
    input  logic                               scan_mode_i,
    input  logic                               scan_en_i,
    // Network interface of this position: events, injection, counters and state
    input  ori_pkg::err_evt_t                  ni_hdr_err_i,
    input  ori_pkg::err_evt_t                  ni_pl_err_i,
    input  ori_pkg::ni_evt_t                   ni_evt_i,
    output ori_pkg::inj_t                      ni_inj_o,
    input  logic                               ni_inj_fire_i,
    input  ori_pkg::ni_perf_t                  ni_perf_i,
    input  ori_pkg::mi_perf_t                  mi_perf_i,
    input  ori_pkg::ni_stat_t                  ni_stat_i,
    output logic                               ni_fence_clear_o,
    // MI node registers (address regions)
    output ori_pkg::node_req_t                 mi_req_o,
    input  ori_pkg::node_rsp_t                 mi_rsp_i,
    // NI flit port link layer (rx: its ejection side, tx: its injection side)
    input  ori_pkg::link_evt_t                 ni_link_rx_evt_i,
    input  ori_pkg::link_evt_t                 ni_link_tx_evt_i,
    input  ori_pkg::link_perf_t                ni_link_perf_i,
    output ori_pkg::link_inj_t                 ni_link_inj_o,
    input  logic                               ni_link_inj_fwd_fire_i,
    input  logic                               ni_link_inj_bwd_fire_i
);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(LocalIffEndpoint, PortEn[ori_pkg::PortLocal] == (Kind != ori_pkg::EpNone))

  ori_pkg::node_req_t                 rtr_req;
  ori_pkg::node_rsp_t                 rtr_rsp;
  ori_pkg::err_evt_t   [NumPorts-1:0] rtr_hdr_err;
  ori_pkg::err_evt_t   [NumPorts-1:0] rtr_pl_err;
  ori_pkg::inj_t       [NumPorts-1:0] rtr_inj;
  logic                [NumPorts-1:0] rtr_inj_fire;
  ori_pkg::port_perf_t [NumPorts-1:0] rtr_perf;
  logic                               rtr_gated;
  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_link_rx_evt;
  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_link_tx_evt;
  ori_pkg::link_perf_t [NumPorts-1:0] rtr_link_perf;
  ori_pkg::link_inj_t  [NumPorts-1:0] rtr_link_inj;
  logic                [NumPorts-1:0] rtr_link_fwd_fire;
  logic                [NumPorts-1:0] rtr_link_bwd_fire;

  ori_router #(
      .Cfg       (Cfg),
      .PortEn    (PortEn),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t)
  ) u_router (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .strap_i            (strap_i),
      .in_fwd_i           (in_fwd_i),
      .in_bwd_o           (in_bwd_o),
      .out_fwd_o          (out_fwd_o),
      .out_bwd_i          (out_bwd_i),
      .node_req_i         (rtr_req),
      .node_rsp_o         (rtr_rsp),
      .hdr_err_o          (rtr_hdr_err),
      .pl_err_o           (rtr_pl_err),
      .inj_i              (rtr_inj),
      .inj_fire_o         (rtr_inj_fire),
      .clkgate_en_i       (clkgate_en_i),
      .scan_mode_i        (scan_mode_i),
      .scan_en_i          (scan_en_i),
      .perf_o             (rtr_perf),
      .gated_o            (rtr_gated),
      .link_rx_evt_o      (rtr_link_rx_evt),
      .link_tx_evt_o      (rtr_link_tx_evt),
      .link_perf_o        (rtr_link_perf),
      .link_inj_i         (rtr_link_inj),
      .link_inj_fwd_fire_o(rtr_link_fwd_fire),
      .link_inj_bwd_fire_o(rtr_link_bwd_fire)
  );

  ori_noc_node #(
      .Cfg   (Cfg),
      .PortEn(PortEn),
      .Kind  (Kind)
  ) u_node (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .strap_i                (strap_i),
      .chain_i                (chain_i),
      .chain_o                (chain_o),
      .summary_i              (summary_i),
      .summary_o              (summary_o),
      .cnt_ctrl_i             (cnt_ctrl_i),
      .rtr_req_o              (rtr_req),
      .rtr_rsp_i              (rtr_rsp),
      .rtr_hdr_err_i          (rtr_hdr_err),
      .rtr_pl_err_i           (rtr_pl_err),
      .rtr_inj_o              (rtr_inj),
      .rtr_inj_fire_i         (rtr_inj_fire),
      .rtr_perf_i             (rtr_perf),
      .rtr_gated_i            (rtr_gated),
      .rtr_link_rx_evt_i      (rtr_link_rx_evt),
      .rtr_link_tx_evt_i      (rtr_link_tx_evt),
      .rtr_link_perf_i        (rtr_link_perf),
      .rtr_link_inj_o         (rtr_link_inj),
      .rtr_link_inj_fwd_fire_i(rtr_link_fwd_fire),
      .rtr_link_inj_bwd_fire_i(rtr_link_bwd_fire),
      .ni_hdr_err_i           (ni_hdr_err_i),
      .ni_pl_err_i            (ni_pl_err_i),
      .ni_evt_i               (ni_evt_i),
      .ni_inj_o               (ni_inj_o),
      .ni_inj_fire_i          (ni_inj_fire_i),
      .ni_perf_i              (ni_perf_i),
      .mi_perf_i              (mi_perf_i),
      .ni_stat_i              (ni_stat_i),
      .ni_fence_clear_o       (ni_fence_clear_o),
      .ni_link_rx_evt_i       (ni_link_rx_evt_i),
      .ni_link_tx_evt_i       (ni_link_tx_evt_i),
      .ni_link_perf_i         (ni_link_perf_i),
      .ni_link_inj_o          (ni_link_inj_o),
      .ni_link_inj_fwd_fire_i (ni_link_inj_fwd_fire_i),
      .ni_link_inj_bwd_fire_i (ni_link_inj_bwd_fire_i),
      .mi_req_o               (mi_req_o),
      .mi_rsp_i               (mi_rsp_i)
  );

endmodule
