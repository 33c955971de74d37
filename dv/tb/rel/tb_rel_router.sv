// tb: router error-injection bench top. One ori_router in ori_router_harness (configuration
// index CfgIdx of ori_cfg_pkg, router RouterId, link agents on all five ports), its inj_i and
// inj_fire_o on ori_rel_inj_if, driven by ori_rel_router_test in the place of the error-log
// node. The harness's watchdog ends a hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter int unsigned MaxCycles = 400000
);
  import ori_rel_router_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_tb_cfg_pkg::vc_layer_cfg(CfgIdx);
  localparam logic [ori_pkg::NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  logic clk;

  ori_rel_inj_if inj_if (.clk_i(clk));

  ori_router_harness #(
      .CfgIdx   (CfgIdx),
      .RouterId (RouterId),
      .MaxCycles(MaxCycles)
  ) h (
      .clk       (clk),
      .inj_i     (inj_if.inj),
      .inj_fire_o(inj_if.fire)
  );

  initial begin
    ori_rel_router_test t;
    inj_if.inj = '0;
    #1;
    t = new(CfgIdx, RouterId, PortEn, h.ctl, inj_if, h.in_vifs, h.out_vifs);
    t.start();
    repeat (5) @(posedge clk);
    h.ctl.rst_n <= 1'b1;
    @(posedge clk);
    $display("tb: rel inject router cfg%0d r%0d, ports %b", CfgIdx, RouterId, PortEn);
    t.run();
    ori_tb_util_pkg::ori_tb_finish(t.errors);
  end

endmodule
