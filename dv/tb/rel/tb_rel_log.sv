// tb: error-log node bench top. One ori_err_log (configuration index CfgIdx of ori_cfg_pkg,
// router RouterId, with or without an NI and an MI) with every port on ori_rel_log_if, driven
// and checked by ori_rel_log_test. A watchdog ends a hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter bit          HasNi     = 1'b1,
    parameter bit          HasMi     = 1'b1,
    parameter int unsigned MaxCycles = 1000000
);
  import ori_rel_log_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgIdx);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_rel_log_if lif (.clk_i(clk));

  ori_rel_pkg::sum_t sum_in;
  ori_rel_pkg::sum_t sum_out;

  assign sum_in.group    = lif.summary_in[ori_pkg::MaxRouters+1:2];
  assign sum_in.timeout  = lif.summary_in[1];
  assign sum_in.error    = lif.summary_in[0];
  assign lif.summary_out = {sum_out.group, sum_out.timeout, sum_out.error};

  ori_err_log #(
      .Cfg      (Cfg),
      .RtrPortEn(PortEn),
      .HasNi    (HasNi),
      .HasMi    (HasMi)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (lif.rst_n),
      .node_i        (ori_strap_pkg::router_strap(Cfg, RouterId).node),
      .rtr_hdr_err_i (lif.rtr_hdr_err),
      .rtr_pl_err_i  (lif.rtr_pl_err),
      .ni_hdr_err_i  (lif.ni_hdr_err),
      .ni_pl_err_i   (lif.ni_pl_err),
      .ni_evt_i      (lif.ni_evt),
      .summary_i     (sum_in),
      .summary_o     (sum_out),
      .link_flag_i   (lif.link_flag),
      .rtr_inj_o     (lif.rtr_inj),
      .rtr_inj_fire_i(lif.rtr_inj_fire),
      .ni_inj_o      (lif.ni_inj),
      .ni_inj_fire_i (lif.ni_inj_fire),
      .node_req_i    (lif.node_req),
      .node_rsp_o    (lif.node_rsp),
      .mi_req_o      (lif.mi_req),
      .mi_rsp_i      (lif.mi_rsp)
  );

  initial begin
    ori_rel_log_test t;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    lif.rst_n = 1'b1;
    lif.rst_n <= #100ps 1'b0;
    lif.node_req   = '0;
    lif.summary_in = '0;
    lif.link_flag  = 1'b0;
    #1;
    t = new(lif, CfgIdx, RouterId, PortEn, HasNi, HasMi);
    t.start();
    repeat (5) @(posedge clk);
    lif.rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("tb: rel log cfg%0d r%0d, ports %b, NI %0d, MI %0d", CfgIdx, RouterId, PortEn, HasNi,
             HasMi);
    t.run();
    ori_tb_util_pkg::ori_tb_finish(t.errors);
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", MaxCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
