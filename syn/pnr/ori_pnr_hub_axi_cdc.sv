// ori_pnr_hub_axi_cdc: the flow's top module of a crossing layout partition of the sensor
// hub: one ori_axi_cdc with the hub's configuration and AXI types, every port passed through
// by name. The flow gives the top module value parameters only (a type parameter cannot be
// overridden there), so the hub's types are fixed here; EpIsManager and Lite, the partition's
// shape, come from the partition settings (syn/pnr/<partition>/config.mk).
// Latency and handshakes: those of ori_axi_cdc; no logic of its own.
module ori_pnr_hub_axi_cdc #(
    parameter bit EpIsManager = 1'b1,
    parameter bit Lite        = 1'b0
) (
    input  logic                        ep_clk_i,
    input  logic                        ep_rst_ni,
    input  logic                        noc_clk_i,
    input  logic                        noc_rst_ni,
    input  logic                        scan_mode_i,
    input  logic                        ep_qreq_i,
    output logic                        ep_qack_o,
    input  logic                        noc_qreq_i,
    output logic                        noc_qreq_o,
    input  logic                        noc_qack_i,
    input  ori_hub_types_pkg::axi_req_t axi_mgr_req_i,
    output ori_hub_types_pkg::axi_rsp_t axi_mgr_rsp_o,
    output ori_hub_types_pkg::axi_req_t axi_sub_req_o,
    input  ori_hub_types_pkg::axi_rsp_t axi_sub_rsp_i
);

  ori_axi_cdc #(
      .Cfg        (ori_cfg_pkg::HubCfg),
      .EpIsManager(EpIsManager),
      .Lite       (Lite),
      .aw_chan_t  (ori_hub_types_pkg::axi_aw_chan_t),
      .w_chan_t   (ori_hub_types_pkg::axi_w_chan_t),
      .b_chan_t   (ori_hub_types_pkg::axi_b_chan_t),
      .ar_chan_t  (ori_hub_types_pkg::axi_ar_chan_t),
      .r_chan_t   (ori_hub_types_pkg::axi_r_chan_t),
      .axi_req_t  (ori_hub_types_pkg::axi_req_t),
      .axi_rsp_t  (ori_hub_types_pkg::axi_rsp_t)
  ) u_part (
      .*
  );

endmodule
