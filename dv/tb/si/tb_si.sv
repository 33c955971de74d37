// tb: bench of ori_ni_si (AXI network interface specification, "Subordinate interface"). The
// SI's ejection inputs are driven by ori_si_flit_drv through an ori_ni_if (as the NI flit
// port's ejection buffers would present request and W packets from many sources), its
// injection outputs go to an ori_ni_sink (B and R packets), its AXI4 manager port to a
// memory-backed subordinate agent through ori_axi_if, watched by ori_axi_checker.
// Parameters: CfgSel (ori_cfg_pkg::cfg_by_index), NodeId, Lite. Plusarg +si_test=random|
// directed|reset|lite|wseq|wfull selects the mode of ori_si_test. The timeout timebase comes
// from ori_si_tb_if (1000 ticks of 64 cycles unless the test sets another). Clock period 2 ns;
// a watchdog ends a hung run with TEST FAILED.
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
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, AddrW, DataW, IdW, UserW)

  logic                      clk = 1'b0;
  logic                      rst_n;
  ori_axi_req_t              axi_req;
  ori_axi_rsp_t              axi_rsp;
  logic         [NumCls-1:0] si_inj_valid;
  logic         [NumCls-1:0] si_inj_ready;
  ori_ni_flit_t [NumCls-1:0] si_inj_flit;
  logic         [NumCls-1:0] si_ej_valid;
  logic         [NumCls-1:0] si_ej_ready;
  ori_ni_flit_t [NumCls-1:0] si_ej_flit;
  int unsigned               evt_cnt      [4];

  always #1ns clk = ~clk;

  ori_si_tb_if tb_if (.clk_i(clk));
  ori_ni_if ni_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  ori_axi_if axi_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = tb_if.rst_ni;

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

  ori_axi_if_rsp_adapter #(
      .AddrW    (AddrW),
      .DataW    (DataW),
      .IdW      (IdW),
      .UserW    (UserW),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t)
  ) u_axi_adapter (
      .bus      (axi_bus),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  ori_ni_si #(
      .Cfg      (Cfg),
      .NodeId   (NodeId),
      .Lite     (Lite),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t),
      .ni_flit_t(ori_ni_flit_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .inj_valid_o    (si_inj_valid),
      .inj_ready_i    (si_inj_ready),
      .inj_flit_o     (si_inj_flit),
      .ej_valid_i     (si_ej_valid),
      .ej_ready_o     (si_ej_ready),
      .ej_flit_i      (si_ej_flit),
      .timeout_tick_i (tb_if.timeout_tick),
      .timeout_limit_i(tb_if.timeout_limit),
      .evt_o          (tb_if.evt)
  );

  ori_axi_checker #(
      .AddrW      (AddrW),
      .DataW      (DataW),
      .IdW        (IdW),
      .UserW      (UserW),
      .Lite       (Lite),
      .MaxOutPerId(Lite ? 256 : 16)
  ) u_axi_checker (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .aw_valid(axi_req.aw_valid),
      .aw_ready(axi_rsp.aw_ready),
      .aw_id   (axi_req.aw.id),
      .aw_addr (axi_req.aw.addr),
      .aw_len  (axi_req.aw.len),
      .aw_size (axi_req.aw.size),
      .aw_burst(axi_req.aw.burst),
      .aw_cache(axi_req.aw.cache),
      .aw_prot (axi_req.aw.prot),
      .aw_user (axi_req.aw.user),
      .w_valid (axi_req.w_valid),
      .w_ready (axi_rsp.w_ready),
      .w_data  (axi_req.w.data),
      .w_strb  (axi_req.w.strb),
      .w_last  (axi_req.w.last),
      .w_user  (axi_req.w.user),
      .b_valid (axi_rsp.b_valid),
      .b_ready (axi_req.b_ready),
      .b_id    (axi_rsp.b.id),
      .b_resp  (axi_rsp.b.resp),
      .b_user  (axi_rsp.b.user),
      .ar_valid(axi_req.ar_valid),
      .ar_ready(axi_rsp.ar_ready),
      .ar_id   (axi_req.ar.id),
      .ar_addr (axi_req.ar.addr),
      .ar_len  (axi_req.ar.len),
      .ar_size (axi_req.ar.size),
      .ar_burst(axi_req.ar.burst),
      .ar_cache(axi_req.ar.cache),
      .ar_prot (axi_req.ar.prot),
      .ar_user (axi_req.ar.user),
      .r_valid (axi_rsp.r_valid),
      .r_ready (axi_req.r_ready),
      .r_id    (axi_rsp.r.id),
      .r_data  (axi_rsp.r.data),
      .r_resp  (axi_rsp.r.resp),
      .r_last  (axi_rsp.r.last),
      .r_user  (axi_rsp.r.user)
  );

  // Event pulses, counted for the log.
  initial evt_cnt = '{default: 0};
  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_if.evt.proto_err) evt_cnt[0]++;
      if (tb_if.evt.decerr) evt_cnt[1]++;
      if (tb_if.evt.poison_rsp) evt_cnt[2]++;
      if (tb_if.evt.discard) evt_cnt[3]++;
    end
  end

  initial begin
    string                     mode;
    ori_si_tb_pkg::ori_si_test test;
    tb_if.rst_ni     = 1'b0;
    ni_bus.inj_valid = '0;
    if (!$value$plusargs("si_test=%s", mode)) mode = "random";
    $display("ori_ni_si bench: configuration %0d, node %0d, Lite %0d, mode %s", CfgSel, NodeId,
             Lite, mode);
    test = new(Cfg, NodeId, Lite, tb_if, ni_bus, axi_bus);
    test.run(mode);
    $display("SI events: %0d protocol error, %0d DECERR, %0d poisoned response, %0d discard",
             evt_cnt[0], evt_cnt[1], evt_cnt[2], evt_cnt[3]);
    if (test.errors() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d check(s) failed", test.errors());
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
