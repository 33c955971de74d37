// ori_pnr_hub_cfg: the flow's top module of the register-unit layout partition of the sensor
// hub: ori_noc_cfg with the hub's configuration and APB4 types, every port passed through by
// name. The flow gives the top module value parameters only (a type parameter cannot be
// overridden there), so the hub's types are fixed here.
// Latency and handshakes: those of ori_noc_cfg; no logic of its own.
module ori_pnr_hub_cfg #(
    localparam int unsigned TimeoutW   = ori_pkg::TimeoutW,
    localparam int unsigned MaxRouters = ori_pkg::MaxRouters
) (
    input  logic                                         clk_cfg_i,
    input  logic                                         rst_cfg_ni,
    input  ori_hub_types_pkg::apb_req_t                  apb_req_i,
    output ori_hub_types_pkg::apb_rsp_t                  apb_rsp_o,
    input  logic                                         clk_noc_i,
    input  logic                                         rst_noc_ni,
    input  logic                                         scan_mode_i,
    output ori_pkg::chain_t                              chain_o,
    input  ori_pkg::chain_t                              chain_i,
    input  ori_rel_pkg::sum_t                            summary_i,
    output logic                                         clkgate_en_o,
    output ori_pkg::cnt_ctrl_t                           cnt_ctrl_o,
    output logic                        [MaxRouters-1:0] quiesce_req_o,
    input  logic                        [MaxRouters-1:0] quiesce_ack_i,
    output logic                                         timeout_tick_o,
    output logic                        [  TimeoutW-1:0] timeout_limit_o,
    output logic                        [  TimeoutW-1:0] si_timeout_limit_o,
    output logic                                         irq_error_o,
    output logic                                         irq_timeout_o
);

  ori_noc_cfg #(
      .Cfg      (ori_cfg_pkg::HubCfg),
      .AddrW    (ori_hub_types_pkg::ApbAddrW),
      .DataW    (ori_hub_types_pkg::ApbDataW),
      .apb_req_t(ori_hub_types_pkg::apb_req_t),
      .apb_rsp_t(ori_hub_types_pkg::apb_rsp_t)
  ) u_part (
      .*
  );

endmodule
