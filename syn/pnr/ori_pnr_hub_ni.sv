// ori_pnr_hub_ni: the flow's top module of an NI layout partition of the sensor hub: one
// ori_noc_ni with the hub's configuration and types, every port passed through by name. The
// flow gives the top module value parameters only (a type parameter cannot be overridden
// there), so the hub's types are fixed here; Kind, the partition's shape, comes from the
// partition settings (syn/pnr/<partition>/config.mk).
// Latency and handshakes: those of ori_noc_ni; no logic of its own.
module ori_pnr_hub_ni #(
    parameter ori_pkg::ep_e Kind = ori_pkg::EpMiAxi4
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                         [ori_pkg::MaxNodeW-1:0] node_i,
    input  ori_hub_types_pkg::axi_req_t                          axi_req_i,
    output ori_hub_types_pkg::axi_rsp_t                          axi_rsp_o,
    output ori_hub_types_pkg::axi_req_t                          axi_req_o,
    input  ori_hub_types_pkg::axi_rsp_t                          axi_rsp_i,
    input  logic                                                 qreq_i,
    output logic                                                 qack_o,
    output ori_hub_types_pkg::link_fwd_t                         inj_fwd_o,
    input  ori_hub_types_pkg::link_bwd_t                         inj_bwd_i,
    input  ori_hub_types_pkg::link_fwd_t                         ej_fwd_i,
    output ori_hub_types_pkg::link_bwd_t                         ej_bwd_o,
    input  ori_pkg::node_req_t                                   mi_node_req_i,
    output ori_pkg::node_rsp_t                                   mi_node_rsp_o,
    input  logic                                                 timeout_tick_i,
    input  logic                         [ori_pkg::TimeoutW-1:0] timeout_limit_i,
    input  logic                         [ori_pkg::TimeoutW-1:0] sub_timeout_limit_i,
    output ori_pkg::err_evt_t                                    hdr_err_o,
    output ori_pkg::err_evt_t                                    pl_err_o,
    output ori_pkg::ni_evt_t                                     evt_o,
    input  ori_pkg::inj_t                                        inj_i,
    output logic                                                 inj_fire_o,
    output ori_pkg::ni_perf_t                                    ni_perf_o,
    output ori_pkg::mi_perf_t                                    mi_perf_o,
    output ori_pkg::ni_stat_t                                    stat_o,
    input  logic                                                 fence_clear_i,
    input  logic                                                 clkgate_en_i,
    input  logic                                                 scan_mode_i,
    input  logic                                                 scan_en_i,
    output ori_pkg::link_evt_t                                   link_rx_evt_o,
    output ori_pkg::link_evt_t                                   link_tx_evt_o,
    output ori_pkg::link_perf_t                                  link_perf_o,
    input  ori_pkg::link_inj_t                                   link_inj_i,
    output logic                                                 link_inj_fwd_fire_o,
    output logic                                                 link_inj_bwd_fire_o
);

  ori_noc_ni #(
      .Cfg       (ori_cfg_pkg::HubCfg),
      .Kind      (Kind),
      .hdr_t     (ori_hub_types_pkg::hdr_t),
      .flit_t    (ori_hub_types_pkg::flit_t),
      .link_fwd_t(ori_hub_types_pkg::link_fwd_t),
      .link_bwd_t(ori_hub_types_pkg::link_bwd_t),
      .ni_flit_t (ori_hub_types_pkg::ni_flit_t),
      .axi_req_t (ori_hub_types_pkg::axi_req_t),
      .axi_rsp_t (ori_hub_types_pkg::axi_rsp_t)
  ) u_part (
      .*
  );

endmodule
