// ori_pnr_axi_cdc: layout partition of one AXI clock crossing of the sensor hub (architecture,
// "Physical design"): ori_axi_cdc with the hub's AXI4 bundles. EpIsManager = 1 is the
// crossing of an MI (AXI4 unless Lite), EpIsManager = 0 that of an SI. The RTL instantiates
// the crossing inside ori_noc_ep with types that its flow top cannot set, so make pnr lays it
// out from this wrapper; the ports are those of ori_axi_cdc.
// Latency and handshakes: those of ori_axi_cdc; no logic of its own.
module ori_pnr_axi_cdc #(
    parameter bit EpIsManager = 1'b1,
    parameter bit Lite        = 1'b0
) (
    // Endpoint clock and pin reset
    input  logic                        ep_clk_i,
    input  logic                        ep_rst_ni,
    // NoC clock and pin reset
    input  logic                        noc_clk_i,
    input  logic                        noc_rst_ni,
    // Test mode
    input  logic                        scan_mode_i,
    // Quiesce: pins (endpoint clock) and register side (NoC clock)
    input  logic                        ep_qreq_i,
    output logic                        ep_qack_o,
    input  logic                        noc_qreq_i,
    output logic                        noc_qreq_o,
    input  logic                        noc_qack_i,
    // AXI manager side and subordinate side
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
  ) u_axi_cdc (
      .ep_clk_i     (ep_clk_i),
      .ep_rst_ni    (ep_rst_ni),
      .noc_clk_i    (noc_clk_i),
      .noc_rst_ni   (noc_rst_ni),
      .scan_mode_i  (scan_mode_i),
      .ep_qreq_i    (ep_qreq_i),
      .ep_qack_o    (ep_qack_o),
      .noc_qreq_i   (noc_qreq_i),
      .noc_qreq_o   (noc_qreq_o),
      .noc_qack_i   (noc_qack_i),
      .axi_mgr_req_i(axi_mgr_req_i),
      .axi_mgr_rsp_o(axi_mgr_rsp_o),
      .axi_sub_req_o(axi_sub_req_o),
      .axi_sub_rsp_i(axi_sub_rsp_i)
  );

endmodule
