// ori_pnr_hub_router_node: the flow's top module of a router-node layout partition of the
// sensor hub: one ori_noc_router_node with the hub's configuration and types, every port
// passed through by name. The flow gives the top module value parameters only (a type
// parameter cannot be overridden there), so the hub's types are fixed here; PortEn and Kind,
// the partition's shape, come from the partition settings (syn/pnr/<partition>/config.mk).
// Latency and handshakes: those of ori_noc_router_node; no logic of its own.
module ori_pnr_hub_router_node #(
    parameter  logic         [ori_pkg::NumPorts-1:0] PortEn   = '1,
    parameter  ori_pkg::ep_e                         Kind     = ori_pkg::EpMiAxi4,
    localparam int unsigned                          NumPorts = ori_pkg::NumPorts
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  ori_pkg::strap_t                             strap_i,
    input  ori_hub_types_pkg::link_fwd_t [NumPorts-1:0] in_fwd_i,
    output ori_hub_types_pkg::link_bwd_t [NumPorts-1:0] in_bwd_o,
    output ori_hub_types_pkg::link_fwd_t [NumPorts-1:0] out_fwd_o,
    input  ori_hub_types_pkg::link_bwd_t [NumPorts-1:0] out_bwd_i,
    input  ori_pkg::chain_t                             chain_i,
    output ori_pkg::chain_t                             chain_o,
    input  ori_rel_pkg::sum_t                           summary_i,
    output ori_rel_pkg::sum_t                           summary_o,
    input  ori_pkg::cnt_ctrl_t                          cnt_ctrl_i,
    input  logic                                        clkgate_en_i,
    input  logic                                        scan_mode_i,
    input  logic                                        scan_en_i,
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
    input  ori_pkg::link_evt_t                          ni_link_rx_evt_i,
    input  ori_pkg::link_evt_t                          ni_link_tx_evt_i,
    input  ori_pkg::link_perf_t                         ni_link_perf_i,
    output ori_pkg::link_inj_t                          ni_link_inj_o,
    input  logic                                        ni_link_inj_fwd_fire_i,
    input  logic                                        ni_link_inj_bwd_fire_i
);

  ori_noc_router_node #(
      .Cfg       (ori_cfg_pkg::HubCfg),
      .PortEn    (PortEn),
      .Kind      (Kind),
      .hdr_t     (ori_hub_types_pkg::hdr_t),
      .flit_t    (ori_hub_types_pkg::flit_t),
      .link_fwd_t(ori_hub_types_pkg::link_fwd_t),
      .link_bwd_t(ori_hub_types_pkg::link_bwd_t)
  ) u_part (
      .*
  );

endmodule
