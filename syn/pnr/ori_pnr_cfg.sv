// ori_pnr_cfg: layout partition of the register unit of the sensor hub (architecture,
// "Physical design"): the APB4 crossing ori_apb_cdc and the register block ori_cfg, connected
// as in ori_noc. The RTL has no module that holds the two, so make pnr lays them out from this
// wrapper. Resets are the synchronized resets of the configuration and NoC domains (the
// reset synchronizers stay at the top level); the other ports are those of the pair in ori_noc.
// Latency and handshakes: those of ori_apb_cdc and ori_cfg; no logic of its own.
module ori_pnr_cfg #(
    localparam ori_pkg::cfg_t Cfg        = ori_cfg_pkg::HubCfg,
    localparam int unsigned   MaxRouters = ori_pkg::MaxRouters,
    localparam int unsigned   TimeoutW   = ori_pkg::TimeoutW
) (
    // Configuration clock, synchronized reset and APB4 subordinate port
    input  logic                                         clk_cfg_i,
    input  logic                                         rst_cfg_ni,
    input  ori_hub_types_pkg::apb_req_t                  apb_req_i,
    output ori_hub_types_pkg::apb_rsp_t                  apb_rsp_o,
    // NoC clock and synchronized reset
    input  logic                                         clk_noc_i,
    input  logic                                         rst_noc_ni,
    // Status chain: out to router 0's stop, back from the last stop
    output ori_pkg::chain_t                              chain_o,
    input  ori_pkg::chain_t                              chain_i,
    // Controls to the fabric
    output logic                                         clkgate_en_o,
    output logic                                         timeout_tick_o,
    output logic                        [  TimeoutW-1:0] timeout_limit_o,
    output logic                        [  TimeoutW-1:0] si_timeout_limit_o,
    output ori_pkg::cnt_ctrl_t                           cnt_ctrl_o,
    output logic                        [MaxRouters-1:0] quiesce_req_o,
    input  logic                        [MaxRouters-1:0] quiesce_ack_i,
    // Error summary from the last error-log node, and the interrupts
    input  logic                                         sum_error_i,
    input  logic                                         sum_timeout_i,
    output logic                                         irq_error_o,
    output logic                                         irq_timeout_o
);

  ori_hub_types_pkg::apb_req_t apb_noc_req;
  ori_hub_types_pkg::apb_rsp_t apb_noc_rsp;

  ori_apb_cdc #(
      .AddrW    (ori_hub_types_pkg::ApbAddrW),
      .DataW    (ori_hub_types_pkg::ApbDataW),
      .apb_req_t(ori_hub_types_pkg::apb_req_t),
      .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
  ) u_apb_cdc (
      .cfg_clk_i    (clk_cfg_i),
      .cfg_rst_ni   (rst_cfg_ni),
      .apb_cfg_req_i(apb_req_i),
      .apb_cfg_rsp_o(apb_rsp_o),
      .noc_clk_i    (clk_noc_i),
      .noc_rst_ni   (rst_noc_ni),
      .apb_noc_req_o(apb_noc_req),
      .apb_noc_rsp_i(apb_noc_rsp)
  );

  ori_cfg #(
      .Cfg      (Cfg),
      .AddrW    (ori_hub_types_pkg::ApbAddrW),
      .apb_req_t(ori_hub_types_pkg::apb_req_t),
      .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
  ) u_cfg (
      .clk_i             (clk_noc_i),
      .rst_ni            (rst_noc_ni),
      .apb_req_i         (apb_noc_req),
      .apb_rsp_o         (apb_noc_rsp),
      .chain_o           (chain_o),
      .chain_i           (chain_i),
      .clkgate_en_o      (clkgate_en_o),
      .cnt_ctrl_o        (cnt_ctrl_o),
      .quiesce_req_o     (quiesce_req_o),
      .quiesce_ack_i     (quiesce_ack_i),
      .timeout_tick_o    (timeout_tick_o),
      .timeout_limit_o   (timeout_limit_o),
      .si_timeout_limit_o(si_timeout_limit_o),
      .sum_error_i       (sum_error_i),
      .sum_timeout_i     (sum_timeout_i),
      .irq_error_o       (irq_error_o),
      .irq_timeout_o     (irq_timeout_o)
  );

endmodule
