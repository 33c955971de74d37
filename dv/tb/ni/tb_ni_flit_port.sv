// tb: bench of ori_ni_flit_port (network document, "ori_ni_flit_port"). The design's typed
// ports are mapped onto the agents' interfaces: the injection link (out_fwd_o, out_bwd_i) onto
// an ori_link_if read by the link receiver, the ejection link (in_fwd_i, in_bwd_o) onto an
// ori_link_if driven by the link driver, the class channels onto ori_ni_if (NI agent), the
// error events onto ori_ni_tb_if. Parameters: CfgSel (ori_tb_cfg_pkg::vc_layer_cfg), NodeId.
// Plusarg +ni_test=inject|eject|errors selects the test class. The clock period is 2 ns; a
// watchdog ends a hung run with TEST FAILED.
`include "ori_typedef.svh"

module tb #(
    parameter int unsigned CfgSel = 0,
    parameter int unsigned NodeId = 5
);

  localparam ori_pkg::cfg_t Cfg = ori_tb_cfg_pkg::vc_layer_cfg(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned WatchdogCycles = 400000;

  `ORI_TYPEDEF_NOC(ori, Cfg)

  localparam int unsigned FlitW = $bits(ori_flit_t);

  logic                       clk = 1'b0;
  logic                       rst_n;

  ori_link_fwd_t              out_fwd;
  ori_link_bwd_t              out_bwd;
  ori_link_fwd_t              in_fwd;
  ori_link_bwd_t              in_bwd;
  logic          [NumCls-1:0] inj_valid;
  logic          [NumCls-1:0] inj_ready;
  ori_ni_flit_t  [NumCls-1:0] inj_flit;
  logic          [NumCls-1:0] ej_valid;
  logic          [NumCls-1:0] ej_ready;
  ori_ni_flit_t  [NumCls-1:0] ej_flit;

  always #1ns clk = ~clk;

  ori_ni_tb_if tb_if (.clk_i(clk));
  ori_link_if inj_link (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  ori_link_if ej_link (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  ori_ni_if ni_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n          = tb_if.rst_ni;

  // Injection link: the port's output register to the receiver agent.
  assign inj_link.flit  = ori_tb_flit_pkg::flit_vec_t'(out_fwd.flit);
  assign inj_link.valid = out_fwd.valid;
  assign out_bwd.credit = inj_link.credit;
  // Ejection link: the driver agent to the port.
  assign in_fwd.flit    = ori_flit_t'(ej_link.flit[FlitW-1:0]);
  assign in_fwd.valid   = ej_link.valid;
  assign ej_link.credit = in_bwd.credit;

  ori_ni_if_adapter #(
      .NodeW    (ori_pkg::node_w(Cfg)),
      .DataW    (Cfg.flit_data_w),
      .ni_flit_t(ori_ni_flit_t)
  ) u_adapter (
      .bus        (ni_bus),
      .inj_valid_o(inj_valid),
      .inj_ready_i(inj_ready),
      .inj_flit_o (inj_flit),
      .ej_valid_i (ej_valid),
      .ej_ready_o (ej_ready),
      .ej_flit_i  (ej_flit)
  );

  ori_pkg::ni_perf_t perf;  // not checked by this bench
  logic              idle;

  ori_ni_flit_port #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t),
      .ni_flit_t (ori_ni_flit_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .node_i     (ori_strap_pkg::router_strap(Cfg, NodeId).node),
      .inj_valid_i(inj_valid),
      .inj_ready_o(inj_ready),
      .inj_flit_i (inj_flit),
      .ej_valid_o (ej_valid),
      .ej_ready_i (ej_ready),
      .ej_flit_o  (ej_flit),
      .out_fwd_o  (out_fwd),
      .out_bwd_i  (out_bwd),
      .in_fwd_i   (in_fwd),
      .in_bwd_o   (in_bwd),
      .hdr_err_o  (tb_if.hdr_err),
      .pl_err_o   (tb_if.pl_err),
      .perf_o     (perf),
      .idle_o     (idle)
  );

  initial begin
    string                            test;
    int unsigned                      errors;
    ori_ni_tb_pkg::ori_ni_inject_test inj;
    ori_ni_tb_pkg::ori_ni_eject_test  ej;
    if (FlitW != ori_tb_flit_pkg::tb_cfg(CfgSel).flit_w) begin
      $fatal(1, "flit width %0d, the specification gives %0d", FlitW, ori_tb_flit_pkg::tb_cfg(
             CfgSel).flit_w);
    end
    if (!$value$plusargs("ni_test=%s", test)) test = "inject";
    $display("ori_ni_flit_port bench: configuration %0d, node %0d, test %s", CfgSel, NodeId, test);
    if (test == "inject") begin
      inj = new("ni_inject", tb_if, inj_link, ni_bus, CfgSel, NodeId);
      inj.run();
      errors = inj.errors;
    end else if (test == "eject" || test == "errors") begin
      ej = new(
          (test == "errors") ? "ni_eject_errors" : "ni_eject",
          tb_if,
          ej_link,
          ni_bus,
          CfgSel,
          NodeId,
          test == "errors"
      );
      ej.run();
      errors = ej.errors;
    end else begin
      $error("unknown test %s", test);
      errors = 1;
    end
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  // The idle side of the bench: the injection channels carry nothing in the ejection tests,
  // and the ejection link carries nothing in the injection test.
  initial begin
    ni_bus.inj_valid = '0;
    ni_bus.ej_ready  = '0;
    ej_link.valid    = '0;
    ej_link.flit     = '0;
    inj_link.credit  = '0;
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
