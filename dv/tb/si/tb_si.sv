// tb: bench of ori_ni_si (AXI subordinate interface specification). ori_ni_node (IsMi 0) holds
// the SI, the AXI adapter to a memory-backed subordinate agent and the AXI checker. The SI's
// ejection inputs are driven by ori_si_flit_drv through an ori_ni_if (as the NI flit port's
// ejection buffers would present request and W packets from many sources), its injection
// outputs go to an ori_ni_sink (B and R packets). Reset, timebase, subordinate timeout limit
// (512 ticks of 64 cycles unless the test sets another), quiesce, fence clear and event
// counts are in ori_ni_ctl_if. Parameters: CfgSel (ori_cfg_pkg::cfg_by_index), NodeId, Lite.
// Plusarg +si_test=random|directed|reset|lite|wfull (ori_si_test), pairing
// (ori_si_pairing_test), order_full (ori_si_order_full_test), fence (ori_si_fence_test),
// quiesce (ori_si_quiesce_test). Clock period 2 ns; a watchdog ends a hung run with TEST
// FAILED.
// Bench conventions: the top is named tb in every bench, the clock starts from an initial
// value, the bench reset drives flops with both reset styles, and design outputs that no check
// reads stay unconnected in effect.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
`include "ori_typedef.svh"
`include "ori_axi_typedef.svh"

module tb #(
    parameter int unsigned CfgSel = 0,
    parameter int unsigned NodeId = 8,
    parameter bit          Lite   = 1'b0
);

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned WatchdogCycles = 1500000;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic         [NumCls-1:0] si_inj_valid;
  logic         [NumCls-1:0] si_inj_ready;
  ori_ni_flit_t [NumCls-1:0] si_inj_flit;
  logic         [NumCls-1:0] si_ej_valid;
  logic         [NumCls-1:0] si_ej_ready;
  ori_ni_flit_t [NumCls-1:0] si_ej_flit;

  always #1ns clk = ~clk;

  ori_ni_ctl_if tb_if (.clk_i(clk));
  ori_ni_if ni_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  ori_axi_if axi_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = tb_if.rst_n;

  // The agent's injection side feeds the SI's ejection inputs and the SI's injection outputs
  // feed the agent's ejection side.
  ori_ni_if_adapter #(
      .NodeW    (ori_pkg::node_w(Cfg)),
      .DataW    (Cfg.flit_data_w),
      .ni_flit_t(ori_ni_flit_t)
  ) u_ni_adapter (
      .bus        (ni_bus),
      .inj_valid_o(si_ej_valid),
      .inj_ready_i(si_ej_ready),
      .inj_flit_o (si_ej_flit),
      .ej_valid_i (si_inj_valid),
      .ej_ready_o (si_inj_ready),
      .ej_flit_i  (si_inj_flit)
  );

  ori_ni_node #(
      .Cfg      (Cfg),
      .IsMi     (1'b0),
      .NodeId   (NodeId),
      .Lite     (Lite),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t),
      .ni_flit_t(ori_ni_flit_t)
  ) u_si (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bus        (axi_bus),
      .ctl        (tb_if),
      .inj_valid_o(si_inj_valid),
      .inj_ready_i(si_inj_ready),
      .inj_flit_o (si_inj_flit),
      .ej_valid_i (si_ej_valid),
      .ej_ready_o (si_ej_ready),
      .ej_flit_i  (si_ej_flit),
      .perf_o     ()
  );

  initial begin
    string                                mode;
    ori_si_tb_pkg::ori_si_test            test;
    ori_si_tb_pkg::ori_si_pairing_test    t_pairing;
    ori_si_tb_pkg::ori_si_order_full_test t_order_full;
    ori_si_tb_pkg::ori_si_fence_test      t_fence;
    ori_si_tb_pkg::ori_si_quiesce_test    t_quiesce;
    ori_si_tb_pkg::ori_si_reset_evt_test  t_reset_evt;
    ori_si_tb_pkg::ori_si_timer_test      t_timer;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    tb_if.rst_n = 1'b1;
    tb_if.rst_n <= #100ps 1'b0;
    tb_if.prescale          = 63;
    tb_if.sub_timeout_limit = ori_pkg::TimeoutW'(512);
    ni_bus.inj_valid        = '0;
    if (!$value$plusargs("si_test=%s", mode)) mode = "random";
    $display("ori_ni_si bench: configuration %0d, node %0d, Lite %0d, mode %s", CfgSel, NodeId,
             Lite, mode);
    ori_si_tb_pkg::ori_si_test::cfg_sel = int'(CfgSel);
    case (mode)
      "pairing": begin
        t_pairing = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        test      = t_pairing;
      end
      "order_full": begin
        t_order_full = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        test         = t_order_full;
      end
      "fence", "fence_rd", "fence_epoch": begin
        t_fence                  = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        t_fence.stuck_reads_only = (mode == "fence_rd");
        t_fence.stuck_epochs     = (mode != "fence");
        test                     = t_fence;
      end
      "quiesce": begin
        t_quiesce = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        test      = t_quiesce;
      end
      "reset_events": begin
        t_reset_evt = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        test        = t_reset_evt;
      end
      "timer": begin
        t_timer = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
        test    = t_timer;
      end
      default: test = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
    endcase
    test.run(mode);
    $display("SI events: %0d protocol error, %0d DECERR, %0d poisoned response, %0d discard",
             tb_if.n_proto, tb_if.n_decerr, tb_if.n_poison, tb_if.n_discard);
    $display("SI events: %0d sub_timeout", tb_if.n_sub_timeout);
    ori_tb_util_pkg::ori_tb_finish(test.errors());
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
