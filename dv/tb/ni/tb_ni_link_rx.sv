// tb: bench of ori_link_rx, the arrival checker of router input ports and of the NI ejection
// port (router document, "Errors"; network document, "ori_ni_flit_port", the dst check). The
// link driver agent drives in_fwd_i over an ori_link_if; the outputs go to ori_ni_tb_if.
// Parameters: CfgSel (ori_tb_cfg_pkg::vc_layer_cfg), NodeId, CheckDst. The clock period is 2 ns;
// a watchdog ends a hung run with TEST FAILED.
`include "ori_typedef.svh"

module tb #(
    parameter int unsigned CfgSel   = 0,
    parameter int unsigned NodeId   = 5,
    parameter bit          CheckDst = 1'b1
);

  localparam ori_pkg::cfg_t Cfg = ori_tb_cfg_pkg::vc_layer_cfg(CfgSel);
  localparam int unsigned WatchdogCycles = 200000;

  `ORI_TYPEDEF_NOC(ori, Cfg)

  localparam int unsigned FlitW = $bits(ori_flit_t);

  logic          clk = 1'b0;
  logic          rst_n;
  ori_link_fwd_t in_fwd;
  ori_flit_t     acc_flit;

  always #1ns clk = ~clk;

  ori_ni_tb_if tb_if (.clk_i(clk));
  ori_link_if link (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n          = tb_if.rst_ni;
  assign in_fwd.flit    = ori_flit_t'(link.flit[FlitW-1:0]);
  assign in_fwd.valid   = link.valid;
  assign link.credit    = '0;
  assign tb_if.acc_flit = ori_tb_flit_pkg::flit_vec_t'(acc_flit);

  ori_link_rx #(
      .Cfg       (Cfg),
      .CheckDst  (CheckDst),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .node_i     (ori_strap_pkg::router_strap(Cfg, NodeId).node),
      .in_fwd_i   (in_fwd),
      .acc_valid_o(tb_if.acc_valid),
      .acc_flit_o (acc_flit),
      .acc_clean_o(tb_if.acc_clean),
      .disc_o     (tb_if.disc),
      .hdr_err_o  (tb_if.hdr_err)
  );

  initial begin
    ori_ni_tb_pkg::ori_ni_link_rx_test t;
    if (FlitW != ori_tb_flit_pkg::tb_cfg(CfgSel).flit_w) begin
      $fatal(1, "flit width %0d, the specification gives %0d", FlitW, ori_tb_flit_pkg::tb_cfg(
             CfgSel).flit_w);
    end
    $display("ori_link_rx bench: configuration %0d, node %0d, CheckDst %0d", CfgSel, NodeId,
             CheckDst);
    t = new("ni_link_rx", tb_if, link, CfgSel, NodeId, CheckDst);
    t.run();
    ori_tb_util_pkg::ori_tb_finish(t.errors);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
