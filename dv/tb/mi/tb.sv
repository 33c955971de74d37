// tb: unit bench of ori_ni_mi (AXI network interface specification, "Manager interface").
// ori_ni_node (IsMi) holds the MI, the AXI adapter from the manager agent, the AXI checker (burst
// and WLAST rules off: the tests break them on purpose) and the flit port rule; its class
// channels go through ori_ni_if_adapter to the SI-side emulator (ori_mi_si_emu), which stands
// for every destination. Reset, timebase, quiesce, node registers and event counts are in
// ori_ni_ctl_if (timeout limit 1000 ticks of 64 cycles unless a test sets another); the test is
// chosen and its event counts checked by ori_mi_runner. Parameters: CfgSel
// (ori_cfg_pkg::cfg_by_index and the model's configuration index), NodeId, Lite. Plusarg
// +mi_test=NAME (ori_mi_runner lists them). Clock period 2 ns; a watchdog ends a hung run with
// TEST FAILED.
`include "ori_typedef.svh"
`include "ori_axi_typedef.svh"

module tb #(
    parameter int unsigned CfgSel = 0,
    parameter int unsigned NodeId = 0,
    parameter bit          Lite   = 1'b0
);

  import ori_mi_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned WatchdogCycles = 3000000;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic              [NumCls-1:0] inj_valid;
  logic              [NumCls-1:0] inj_ready;
  ori_ni_flit_t      [NumCls-1:0] inj_flit;
  logic              [NumCls-1:0] ej_valid;
  logic              [NumCls-1:0] ej_ready;
  ori_ni_flit_t      [NumCls-1:0] ej_flit;
  ori_pkg::mi_perf_t              perf;

  always #1ns clk = ~clk;

  ori_ni_ctl_if ctl (.clk_i(clk));
  ori_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  ori_ni_if fl (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = ctl.rst_n;

  ori_ni_node #(
      .Cfg      (Cfg),
      .IsMi     (1'b1),
      .NodeId   (NodeId),
      .Lite     (Lite),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t),
      .ni_flit_t(ori_ni_flit_t)
  ) u_mi (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bus        (axi),
      .ctl        (ctl),
      .inj_valid_o(inj_valid),
      .inj_ready_i(inj_ready),
      .inj_flit_o (inj_flit),
      .ej_valid_i (ej_valid),
      .ej_ready_o (ej_ready),
      .ej_flit_i  (ej_flit),
      .perf_o     (perf)
  );

  // The emulator injects toward the MI (the MI's ejection) and takes the MI's injection.
  ori_ni_if_adapter #(
      .NodeW    (ori_pkg::node_w(Cfg)),
      .DataW    (Cfg.flit_data_w),
      .ni_flit_t(ori_ni_flit_t)
  ) u_fl_adapter (
      .bus        (fl),
      .inj_valid_o(ej_valid),
      .inj_ready_i(ej_ready),
      .inj_flit_o (ej_flit),
      .ej_valid_i (inj_valid),
      .ej_ready_o (inj_ready),
      .ej_flit_i  (inj_flit)
  );

  initial begin
    ori_mi_env    env;
    ori_mi_runner runner;
    int unsigned  errs;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    ctl.rst_n = 1'b1;
    ctl.rst_n <= #100ps 1'b0;
    ctl.prescale      = 63;
    ctl.timeout_limit = ori_pkg::TimeoutW'(1000);
    env               = new(axi, fl, ctl, Cfg, int'(CfgSel), Lite);
    env.set_node(int'(NodeId));
    fork
      env.run();
    join_none
    runner = new(env, ctl);
    runner.run(errs);
    ori_tb_util_pkg::ori_tb_finish(errs);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
