// ori_pnr_router_node: layout partition of one router position of the sensor hub (architecture,
// "Physical design"): ori_router and its status node ori_noc_node, connected as in ori_noc.
// The RTL has no module that holds the two, so make pnr lays them out from this wrapper; the
// ports are those that leave the pair in ori_noc (links, status and summary chain, counter
// control, the NI side of the node, clock-gate and scan controls).
// Latency and handshakes: those of ori_router and ori_noc_node; no logic of its own.
module ori_pnr_router_node #(
    parameter  int unsigned   RouterId = 1,
    localparam ori_pkg::cfg_t Cfg      = ori_cfg_pkg::HubCfg,
    localparam int unsigned   NumPorts = ori_pkg::NumPorts
) (
    // Clock and reset (NoC domain, reset already synchronized)
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Router links, indexed by ori_pkg::port_e
    input  ori_hub_types_pkg::link_fwd_t [NumPorts-1:0] in_fwd_i,
    output ori_hub_types_pkg::link_bwd_t [NumPorts-1:0] in_bwd_o,
    output ori_hub_types_pkg::link_fwd_t [NumPorts-1:0] out_fwd_o,
    input  ori_hub_types_pkg::link_bwd_t [NumPorts-1:0] out_bwd_i,
    // Status chain and error summary chain
    input  ori_pkg::chain_t                             chain_i,
    output ori_pkg::chain_t                             chain_o,
    input  ori_rel_pkg::sum_t                           summary_i,
    output ori_rel_pkg::sum_t                           summary_o,
    // Counter control from the register unit
    input  ori_pkg::cnt_ctrl_t                          cnt_ctrl_i,
    // NI side of the status node
    input  ori_pkg::err_evt_t                           ni_hdr_err_i,
    input  ori_pkg::err_evt_t                           ni_pl_err_i,
    input  ori_pkg::ni_evt_t                            ni_evt_i,
    output ori_pkg::inj_t                               ni_inj_o,
    input  logic                                        ni_inj_fire_i,
    input  ori_pkg::ni_perf_t                           ni_perf_i,
    input  ori_pkg::mi_perf_t                           mi_perf_i,
    input  ori_pkg::ni_stat_t                           ni_stat_i,
    output logic                                        ni_fence_clear_o,
    output ori_pkg::node_req_t                          mi_req_o,
    input  ori_pkg::node_rsp_t                          mi_rsp_i,
    // Clock gating and test controls
    input  logic                                        clkgate_en_i,
    input  logic                                        scan_mode_i,
    input  logic                                        scan_en_i
);

  ori_pkg::node_req_t                 rtr_req;
  ori_pkg::node_rsp_t                 rtr_rsp;
  ori_pkg::err_evt_t   [NumPorts-1:0] rtr_hdr_err;
  ori_pkg::err_evt_t   [NumPorts-1:0] rtr_pl_err;
  ori_pkg::inj_t       [NumPorts-1:0] rtr_inj;
  logic                [NumPorts-1:0] rtr_inj_fire;
  ori_pkg::port_perf_t [NumPorts-1:0] rtr_perf;
  logic                               rtr_gated;

  ori_router #(
      .Cfg       (Cfg),
      .RouterId  (RouterId),
      .hdr_t     (ori_hub_types_pkg::hdr_t),
      .flit_t    (ori_hub_types_pkg::flit_t),
      .link_fwd_t(ori_hub_types_pkg::link_fwd_t),
      .link_bwd_t(ori_hub_types_pkg::link_bwd_t)
  ) u_router (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_fwd_i    (in_fwd_i),
      .in_bwd_o    (in_bwd_o),
      .out_fwd_o   (out_fwd_o),
      .out_bwd_i   (out_bwd_i),
      .node_req_i  (rtr_req),
      .node_rsp_o  (rtr_rsp),
      .hdr_err_o   (rtr_hdr_err),
      .pl_err_o    (rtr_pl_err),
      .inj_i       (rtr_inj),
      .inj_fire_o  (rtr_inj_fire),
      .clkgate_en_i(clkgate_en_i),
      .scan_mode_i (scan_mode_i),
      .scan_en_i   (scan_en_i),
      .perf_o      (rtr_perf),
      .gated_o     (rtr_gated)
  );

  ori_noc_node #(
      .Cfg     (Cfg),
      .RouterId(RouterId)
  ) u_node (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chain_i         (chain_i),
      .chain_o         (chain_o),
      .summary_i       (summary_i),
      .summary_o       (summary_o),
      .cnt_ctrl_i      (cnt_ctrl_i),
      .rtr_req_o       (rtr_req),
      .rtr_rsp_i       (rtr_rsp),
      .rtr_hdr_err_i   (rtr_hdr_err),
      .rtr_pl_err_i    (rtr_pl_err),
      .rtr_inj_o       (rtr_inj),
      .rtr_inj_fire_i  (rtr_inj_fire),
      .rtr_perf_i      (rtr_perf),
      .rtr_gated_i     (rtr_gated),
      .ni_hdr_err_i    (ni_hdr_err_i),
      .ni_pl_err_i     (ni_pl_err_i),
      .ni_evt_i        (ni_evt_i),
      .ni_inj_o        (ni_inj_o),
      .ni_inj_fire_i   (ni_inj_fire_i),
      .ni_perf_i       (ni_perf_i),
      .mi_perf_i       (mi_perf_i),
      .ni_stat_i       (ni_stat_i),
      .ni_fence_clear_o(ni_fence_clear_o),
      .mi_req_o        (mi_req_o),
      .mi_rsp_i        (mi_rsp_i)
  );

endmodule
