// ori_noc_cfg: the register-unit partition of ori_noc (integration guide, "Partitions"): the
// APB4 crossing ori_apb_cdc from the configuration clock and the register unit ori_cfg
// (register block, status-chain master, timeout timebase, interrupts), with the reset
// synchronizer of the configuration domain (the NoC domain's reset arrives synchronized).
// Boundary: every output toward the fabric is a register of ori_cfg (field flops, the chain
// master's word, the tick, the interrupts); the chain and summary words arrive from the last
// stop's and error log's registers, the quiesce acknowledges through ori_cfg's entry register.
// scan_mode_i makes the reset synchronizer pass its pin reset.
// Latency and handshakes: APB4 at the configuration port, through the four-phase crossing;
// those of ori_cfg behind it (register document, "Latency").
`include "ori_assert.svh"

module ori_noc_cfg #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   AddrW      = 32,
    parameter  int unsigned   DataW      = 32,
    parameter  type           apb_req_t  = logic,
    parameter  type           apb_rsp_t  = logic,
    localparam int unsigned   TimeoutW   = ori_pkg::TimeoutW,
    localparam int unsigned   MaxRouters = ori_pkg::MaxRouters
) (
    // Configuration clock, its pin reset and the APB4 subordinate port
    input  logic                                clk_cfg_i,
    input  logic                                rst_cfg_ni,
    input  apb_req_t                            apb_req_i,
    output apb_rsp_t                            apb_rsp_o,
    // NoC clock and the NoC domain's synchronized reset
    input  logic                                clk_noc_i,
    input  logic                                rst_noc_ni,
    // Test: reset synchronizer passes the pin reset
    input  logic                                scan_mode_i,
    // Status chain: to the stop of router 0, from the stop of the last router
    output ori_pkg::chain_t                     chain_o,
    input  ori_pkg::chain_t                     chain_i,
    // Summary chain from the last error-log node
    input  ori_rel_pkg::sum_t                   summary_i,
    // Controls to the fabric
    output logic                                clkgate_en_o,
    output ori_pkg::cnt_ctrl_t                  cnt_ctrl_o,
    output logic               [MaxRouters-1:0] quiesce_req_o,
    input  logic               [MaxRouters-1:0] quiesce_ack_i,
    output logic                                timeout_tick_o,
    output logic               [  TimeoutW-1:0] timeout_limit_o,
    output logic               [  TimeoutW-1:0] si_timeout_limit_o,
    // Level interrupts (NoC clock domain, register outputs)
    output logic                                irq_error_o,
    output logic                                irq_timeout_o
);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))

  logic     rst_cfg_n;
  apb_req_t apb_noc_req;
  apb_rsp_t apb_noc_rsp;

  ori_rst_sync u_rst_sync_cfg (
      .clk_i      (clk_cfg_i),
      .rst_ni     (rst_cfg_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (rst_cfg_n)
  );

  ori_apb_cdc #(
      .AddrW    (AddrW),
      .DataW    (DataW),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb_cdc (
      .cfg_clk_i    (clk_cfg_i),
      .cfg_rst_ni   (rst_cfg_n),
      .apb_cfg_req_i(apb_req_i),
      .apb_cfg_rsp_o(apb_rsp_o),
      .noc_clk_i    (clk_noc_i),
      .noc_rst_ni   (rst_noc_ni),
      .apb_noc_req_o(apb_noc_req),
      .apb_noc_rsp_i(apb_noc_rsp)
  );

  ori_cfg #(
      .Cfg      (Cfg),
      .AddrW    (AddrW),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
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
      .sum_error_i       (summary_i.error),
      .sum_timeout_i     (summary_i.timeout),
      .sum_group_i       (summary_i.group),
      .irq_error_o       (irq_error_o),
      .irq_timeout_o     (irq_timeout_o)
  );

endmodule
