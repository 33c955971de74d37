// tb: regs_global bench. Three ori_cfg instances, each behind its own APB manager: the edge
// fabric (EdgeCfg, 32-bit APB address), the edge fabric with YX routing (EdgeYxCfg) and the
// sensor hub (HubCfg, 20-bit APB address). Each chain output returns to its input through
// one register, so a node window request returns unanswered; the summary and group inputs
// and the quiesce acknowledges are driven by the test. The expected configuration readback numbers are typed here from the architecture's
// configuration table; ori_tb_global_test runs the steps on the three in parallel. Clock
// period 2 ns; a watchdog ends a hung run with TEST FAILED.
`include "ori_apb_typedef.svh"

// The test layout names every bench's top module tb (--top-module tb).
/* verilator lint_off DECLFILENAME */
module tb;

  localparam int unsigned NumDut = 3;
  localparam int unsigned WatchdogNs = 2000000;

  `ORI_TYPEDEF_APB(tb_apb32, 32, 32)
  `ORI_TYPEDEF_APB(tb_apb20, 20, 32)

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_tb_regs_ctl_if u_ctl[NumDut] (.clk_i(clk));
  ori_apb_if u_apb_edge (
      .clk_i (clk),
      .rst_ni(u_ctl[0].rst_n)
  );
  ori_apb_if u_apb_edge_yx (
      .clk_i (clk),
      .rst_ni(u_ctl[1].rst_n)
  );
  ori_apb_if u_apb_hub (
      .clk_i (clk),
      .rst_ni(u_ctl[2].rst_n)
  );

  tb_apb32_req_t   edge_req;
  tb_apb32_rsp_t   edge_rsp;
  tb_apb32_req_t   edge_yx_req;
  tb_apb32_rsp_t   edge_yx_rsp;
  tb_apb20_req_t   hub_req;
  tb_apb20_rsp_t   hub_rsp;
  ori_pkg::chain_t chain_out   [NumDut];
  ori_pkg::chain_t chain_back  [NumDut];

  ori_apb_if_adapter #(
      .AddrW    (32),
      .apb_req_t(tb_apb32_req_t),
      .apb_rsp_t(tb_apb32_rsp_t)
  ) u_adapt_edge (
      .bus      (u_apb_edge),
      .apb_req_o(edge_req),
      .apb_rsp_i(edge_rsp)
  );

  ori_apb_if_adapter #(
      .AddrW    (32),
      .apb_req_t(tb_apb32_req_t),
      .apb_rsp_t(tb_apb32_rsp_t)
  ) u_adapt_edge_yx (
      .bus      (u_apb_edge_yx),
      .apb_req_o(edge_yx_req),
      .apb_rsp_i(edge_yx_rsp)
  );

  ori_apb_if_adapter #(
      .AddrW    (20),
      .apb_req_t(tb_apb20_req_t),
      .apb_rsp_t(tb_apb20_rsp_t)
  ) u_adapt_hub (
      .bus      (u_apb_hub),
      .apb_req_o(hub_req),
      .apb_rsp_i(hub_rsp)
  );

  ori_cfg #(
      .Cfg      (ori_cfg_pkg::EdgeCfg),
      .AddrW    (32),
      .apb_req_t(tb_apb32_req_t),
      .apb_rsp_t(tb_apb32_rsp_t)
  ) u_edge (
      .clk_i             (clk),
      .rst_ni            (u_ctl[0].rst_n),
      .apb_req_i         (edge_req),
      .apb_rsp_o         (edge_rsp),
      .chain_o           (chain_out[0]),
      .chain_i           (chain_back[0]),
      .clkgate_en_o      (u_ctl[0].clkgate_en),
      .timeout_tick_o    (u_ctl[0].timeout_tick),
      .timeout_limit_o   (u_ctl[0].timeout_limit),
      .si_timeout_limit_o(u_ctl[0].si_timeout_limit),
      .cnt_ctrl_o        (u_ctl[0].cnt_ctrl),
      .quiesce_req_o     (u_ctl[0].quiesce_req),
      .quiesce_ack_i     (u_ctl[0].quiesce_ack),
      .sum_error_i       (u_ctl[0].sum_error),
      .sum_timeout_i     (u_ctl[0].sum_timeout),
      .sum_group_i       (u_ctl[0].sum_group),
      .irq_error_o       (u_ctl[0].irq_error),
      .irq_timeout_o     (u_ctl[0].irq_timeout)
  );

  ori_cfg #(
      .Cfg      (ori_cfg_pkg::EdgeYxCfg),
      .AddrW    (32),
      .apb_req_t(tb_apb32_req_t),
      .apb_rsp_t(tb_apb32_rsp_t)
  ) u_edge_yx (
      .clk_i             (clk),
      .rst_ni            (u_ctl[1].rst_n),
      .apb_req_i         (edge_yx_req),
      .apb_rsp_o         (edge_yx_rsp),
      .chain_o           (chain_out[1]),
      .chain_i           (chain_back[1]),
      .clkgate_en_o      (u_ctl[1].clkgate_en),
      .timeout_tick_o    (u_ctl[1].timeout_tick),
      .timeout_limit_o   (u_ctl[1].timeout_limit),
      .si_timeout_limit_o(u_ctl[1].si_timeout_limit),
      .cnt_ctrl_o        (u_ctl[1].cnt_ctrl),
      .quiesce_req_o     (u_ctl[1].quiesce_req),
      .quiesce_ack_i     (u_ctl[1].quiesce_ack),
      .sum_error_i       (u_ctl[1].sum_error),
      .sum_timeout_i     (u_ctl[1].sum_timeout),
      .sum_group_i       (u_ctl[1].sum_group),
      .irq_error_o       (u_ctl[1].irq_error),
      .irq_timeout_o     (u_ctl[1].irq_timeout)
  );

  ori_cfg #(
      .Cfg      (ori_cfg_pkg::HubCfg),
      .AddrW    (20),
      .apb_req_t(tb_apb20_req_t),
      .apb_rsp_t(tb_apb20_rsp_t)
  ) u_hub (
      .clk_i             (clk),
      .rst_ni            (u_ctl[2].rst_n),
      .apb_req_i         (hub_req),
      .apb_rsp_o         (hub_rsp),
      .chain_o           (chain_out[2]),
      .chain_i           (chain_back[2]),
      .clkgate_en_o      (u_ctl[2].clkgate_en),
      .timeout_tick_o    (u_ctl[2].timeout_tick),
      .timeout_limit_o   (u_ctl[2].timeout_limit),
      .si_timeout_limit_o(u_ctl[2].si_timeout_limit),
      .cnt_ctrl_o        (u_ctl[2].cnt_ctrl),
      .quiesce_req_o     (u_ctl[2].quiesce_req),
      .quiesce_ack_i     (u_ctl[2].quiesce_ack),
      .sum_error_i       (u_ctl[2].sum_error),
      .sum_timeout_i     (u_ctl[2].sum_timeout),
      .sum_group_i       (u_ctl[2].sum_group),
      .irq_error_o       (u_ctl[2].irq_error),
      .irq_timeout_o     (u_ctl[2].irq_timeout)
  );

  // CTRL.err_report_en has no port of its own (ori_cfg applies it to the error interrupt):
  // the test samples the field's flop.
  assign u_ctl[0].err_report_en = u_edge.hwif_out.CTRL.err_report_en.value;
  assign u_ctl[1].err_report_en = u_edge_yx.hwif_out.CTRL.err_report_en.value;
  assign u_ctl[2].err_report_en = u_hub.hwif_out.CTRL.err_report_en.value;

  // The chain returns through one register: a request word comes back unanswered.
  for (genvar d = 0; d < NumDut; d++) begin : g_loop
    ori_pkg::chain_t back_q;
    always_ff @(posedge clk or negedge u_ctl[d].rst_n) begin
      if (!u_ctl[d].rst_n) back_q <= '0;
      else back_q <= chain_out[d];
    end
    assign chain_back[d] = back_q;
  end

  initial begin
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    u_ctl[0].rst_n = 1'b1;
    u_ctl[0].rst_n <= #100ps 1'b0;
    u_ctl[1].rst_n = 1'b1;
    u_ctl[1].rst_n <= #100ps 1'b0;
    u_ctl[2].rst_n = 1'b1;
    u_ctl[2].rst_n <= #100ps 1'b0;
    u_ctl[0].sum_error   = 1'b0;
    u_ctl[0].sum_timeout = 1'b0;
    u_ctl[0].sum_group   = '0;
    u_ctl[1].sum_error   = 1'b0;
    u_ctl[1].sum_timeout = 1'b0;
    u_ctl[1].sum_group   = '0;
    u_ctl[2].sum_error   = 1'b0;
    u_ctl[2].sum_timeout = 1'b0;
    u_ctl[2].sum_group   = '0;
    u_ctl[0].quiesce_ack = '0;
    u_ctl[1].quiesce_ack = '0;
    u_ctl[2].quiesce_ack = '0;
  end

  initial begin : main
    ori_tb_regs_pkg::ori_tb_cfg_expect_t exp_edge;
    ori_tb_regs_pkg::ori_tb_cfg_expect_t exp_edge_yx;
    ori_tb_regs_pkg::ori_tb_cfg_expect_t exp_hub;
    ori_apb_agent_pkg::ori_apb_manager   mgr         [NumDut];
    ori_tb_regs_pkg::ori_tb_global_test  test        [NumDut];
    int unsigned                         mismatches;
    exp_edge               = ori_tb_regs_pkg::ori_tb_cfg_expect(1'b0, 1'b0);
    exp_edge_yx            = ori_tb_regs_pkg::ori_tb_cfg_expect(1'b0, 1'b1);
    exp_hub                = ori_tb_regs_pkg::ori_tb_cfg_expect(1'b1, 1'b0);
    mgr[0]                 = new("apb_edge", u_apb_edge);
    mgr[1]                 = new("apb_edge_yx", u_apb_edge_yx);
    mgr[2]                 = new("apb_hub", u_apb_hub);
    test[0]                = new("regs_global.edge", mgr[0], u_ctl[0], exp_edge, 32);
    test[1]                = new("regs_global.edge_yx", mgr[1], u_ctl[1], exp_edge_yx, 32);
    test[2]                = new("regs_global.hub", mgr[2], u_ctl[2], exp_hub, 20);
    test[0].report_figures = 1'b1;
    fork
      test[0].run();
      test[1].run();
      test[2].run();
    join
    mismatches = test[0].errors + test[1].errors + test[2].errors;
    ori_tb_util_pkg::ori_tb_finish(mismatches);
  end

  initial begin : watchdog
    #(WatchdogNs * 1ns);
    $error("watchdog: the test did not end within %0d ns", WatchdogNs);
    $display("TEST FAILED");
    $finish;
  end

endmodule
