// tb: network error-injection bench. ori_net_harness: ori_network of configuration CfgSel
// (ori_net_cfg_pkg; the reference model's index) with one ori_ni_flit_port at every endpoint,
// driven by the NI-side agent. The inj_i of the routers and NI flit ports come from
// ori_rel_net_if, driven by ori_rel_net_test; their inj_fire_o and the error events of every
// router and NI ejection port are copied into it, the endpoint links into ori_net_mon_if for
// the credit balance.
// A watchdog ends a hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgSel    = 0,
    parameter int unsigned MaxCycles = 1000000
);

  import ori_pkg::*;
  import ori_rel_net_pkg::*;

  localparam cfg_t Cfg = ori_net_cfg_pkg::net_cfg(CfgSel);
  localparam int unsigned NumEp = num_ep(Cfg);
  localparam int unsigned NumRouters = num_routers(Cfg);

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_n = 1'b1;
    rst_n <= #100ps 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  always #1ns clk = ~clk;

  ori_net_mon_if u_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  ori_rel_net_if u_rel (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  err_evt_t [NumRouters-1:0][NumPorts-1:0] net_hdr_err;
  err_evt_t [NumRouters-1:0][NumPorts-1:0] net_pl_err;
  inj_t     [NumRouters-1:0][NumPorts-1:0] net_inj;
  logic     [NumRouters-1:0][NumPorts-1:0] net_fire;
  inj_t     [     NumEp-1:0]               ni_inj;
  logic     [     NumEp-1:0]               ni_fire;
  err_evt_t [     NumEp-1:0]               ni_hdr_err;
  err_evt_t [     NumEp-1:0]               ni_pl_err;

  assign net_inj = u_rel.inj[NumRouters-1:0];

  for (genvar r = 0; r < int'(MaxRouters); r++) begin : gen_rtr
    if (r < int'(NumRouters)) begin : gen_present
      assign u_rel.fire[r]    = net_fire[r];
      assign u_rel.hdr_err[r] = net_hdr_err[r];
      assign u_rel.pl_err[r]  = net_pl_err[r];
    end else begin : gen_absent
      assign u_rel.fire[r]    = '0;
      assign u_rel.hdr_err[r] = '0;
      assign u_rel.pl_err[r]  = '0;
    end
  end

  ori_net_harness #(
      .CfgSel(CfgSel)
  ) h (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mon          (u_mon),
      .net_inj_i    (net_inj),
      .net_fire_o   (net_fire),
      .net_hdr_err_o(net_hdr_err),
      .net_pl_err_o (net_pl_err),
      .clkgate_en_i ('0),
      .gated_o      (),
      .net_perf_o   (),
      .ni_inj_i     (ni_inj),
      .ni_fire_o    (ni_fire),
      .ni_hdr_err_o (ni_hdr_err),
      .ni_pl_err_o  (ni_pl_err),
      .ni_perf_o    ()
  );

  // NI flit ports: the reliability interface indexes them by router.
  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    assign ni_inj[e]                           = u_rel.ni_inj[ep_router(Cfg, e)];
    assign u_rel.ni_hdr_err[ep_router(Cfg, e)] = ni_hdr_err[e];
    assign u_rel.ni_pl_err[ep_router(Cfg, e)]  = ni_pl_err[e];
    assign u_rel.ni_fire[ep_router(Cfg, e)]    = ni_fire[e];
  end

  for (genvar r = 0; r < int'(MaxRouters); r++) begin : gen_no_ni
    if (r >= int'(NumRouters) || Cfg.ep[r] == EpNone) begin : gen_tie
      assign u_rel.ni_hdr_err[r] = '0;
      assign u_rel.ni_pl_err[r]  = '0;
      assign u_rel.ni_fire[r]    = 1'b0;
    end
  end

  initial u_mon.err_count = 0;

  initial begin
    ori_rel_net_test t;
    if (ori_model_dpi_pkg::ori_model_num_routers(int'(CfgSel)) != int'(NumRouters)) begin
      $error("reference model configuration %0d has %0d routers, bench %0d", CfgSel,
             ori_model_dpi_pkg::ori_model_num_routers(int'(CfgSel)), NumRouters);
      $display("TEST FAILED");
      $finish;
    end
    u_rel.inj = '0;
    @(posedge clk);
    t = new(CfgSel, Cfg, u_rel, u_mon);
    for (int unsigned e = 0; e < NumEp; e++) t.connect(h.ni_bus[e]);
    t.start();
    while (!rst_n) @(posedge clk);
    repeat (5) @(posedge clk);
    $display("rel net bench: configuration %0d, %0d routers, %0d endpoints", CfgSel, NumRouters,
             NumEp);
    t.run();
    repeat (10) @(posedge clk);
    ori_tb_util_pkg::ori_tb_finish(t.errors);
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles without the end of the test", MaxCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
