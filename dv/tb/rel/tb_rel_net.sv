// tb: network error-injection bench. ori_network of configuration CfgSel (ori_net_cfg_pkg;
// the reference model's index) with one ori_ni_flit_port at every endpoint, driven by the
// NI-side agent. The inj_i of the routers and NI flit ports come from ori_rel_net_if, driven
// by ori_rel_net_test; their inj_fire_o and the error events of every router and NI ejection
// port are copied into it, the endpoint links into ori_net_mon_if for the credit balance.
// A watchdog ends a hung run with TEST FAILED.
`include "ori_typedef.svh"

module tb #(
    parameter int unsigned CfgSel    = 0,
    parameter int unsigned MaxCycles = 1000000
);

  import ori_pkg::*;
  import ori_rel_net_pkg::*;

  localparam cfg_t Cfg = ori_net_cfg_pkg::net_cfg(CfgSel);
  localparam int unsigned NumEp = num_ep(Cfg);
  localparam int unsigned NumRouters = num_routers(Cfg);
  localparam int unsigned NodeW = node_w(Cfg);

  `ORI_TYPEDEF_NOC(ori, Cfg)

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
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

  ori_link_fwd_t [     NumEp-1:0]               ni_to_net_fwd;
  ori_link_bwd_t [     NumEp-1:0]               net_to_ni_bwd;
  ori_link_fwd_t [     NumEp-1:0]               net_to_ni_fwd;
  ori_link_bwd_t [     NumEp-1:0]               ni_to_net_bwd;
  node_req_t     [NumRouters-1:0]               node_req;
  node_rsp_t     [NumRouters-1:0]               node_rsp;
  err_evt_t      [NumRouters-1:0][NumPorts-1:0] net_hdr_err;
  err_evt_t      [NumRouters-1:0][NumPorts-1:0] net_pl_err;
  inj_t          [NumRouters-1:0][NumPorts-1:0] net_inj;
  logic          [NumRouters-1:0][NumPorts-1:0] net_fire;

  assign node_req = '0;
  assign net_inj  = u_rel.inj[NumRouters-1:0];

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

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t)
  ) u_network (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ep_fwd_i  (ni_to_net_fwd),
      .ep_bwd_o  (net_to_ni_bwd),
      .ep_fwd_o  (net_to_ni_fwd),
      .ep_bwd_i  (ni_to_net_bwd),
      .node_req_i(node_req),
      .node_rsp_o(node_rsp),
      .hdr_err_o (net_hdr_err),
      .pl_err_o  (net_pl_err),
      .inj_i     (net_inj),
      .inj_fire_o(net_fire)
  );

  virtual ori_ni_if ni_bus[NumEp];

  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    logic         [NumClasses-1:0] inj_valid;
    logic         [NumClasses-1:0] inj_ready;
    ori_ni_flit_t [NumClasses-1:0] inj_flit;
    logic         [NumClasses-1:0] ej_valid;
    logic         [NumClasses-1:0] ej_ready;
    ori_ni_flit_t [NumClasses-1:0] ej_flit;
    err_evt_t                      hdr_err;
    err_evt_t                      pl_err;
    logic                          fire;

    ori_ni_if u_bus (
        .clk_i (clk),
        .rst_ni(rst_n)
    );

    ori_ni_if_adapter #(
        .NodeW    (NodeW),
        .DataW    (Cfg.flit_data_w),
        .ni_flit_t(ori_ni_flit_t)
    ) u_adapter (
        .bus        (u_bus),
        .inj_valid_o(inj_valid),
        .inj_ready_i(inj_ready),
        .inj_flit_o (inj_flit),
        .ej_valid_i (ej_valid),
        .ej_ready_o (ej_ready),
        .ej_flit_i  (ej_flit)
    );

    ori_ni_flit_port #(
        .Cfg       (Cfg),
        .NodeId    (ep_router(Cfg, e)),
        .hdr_t     (ori_hdr_t),
        .flit_t    (ori_flit_t),
        .link_fwd_t(ori_link_fwd_t),
        .link_bwd_t(ori_link_bwd_t),
        .ni_flit_t (ori_ni_flit_t)
    ) u_flit_port (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .inj_valid_i(inj_valid),
        .inj_ready_o(inj_ready),
        .inj_flit_i (inj_flit),
        .ej_valid_o (ej_valid),
        .ej_ready_i (ej_ready),
        .ej_flit_o  (ej_flit),
        .out_fwd_o  (ni_to_net_fwd[e]),
        .out_bwd_i  (net_to_ni_bwd[e]),
        .in_fwd_i   (net_to_ni_fwd[e]),
        .in_bwd_o   (ni_to_net_bwd[e]),
        .hdr_err_o  (hdr_err),
        .pl_err_o   (pl_err),
        .inj_i      (u_rel.ni_inj[ep_router(Cfg, e)]),
        .inj_fire_o (fire)
    );

    initial ni_bus[e] = u_bus;

    assign u_mon.inj_valid[e]                  = ni_to_net_fwd[e].valid;
    assign u_mon.inj_credit[e]                 = net_to_ni_bwd[e].credit;
    assign u_mon.ej_valid[e]                   = net_to_ni_fwd[e].valid;
    assign u_mon.ej_credit[e]                  = ni_to_net_bwd[e].credit;
    assign u_rel.ni_hdr_err[ep_router(Cfg, e)] = hdr_err;
    assign u_rel.ni_pl_err[ep_router(Cfg, e)]  = pl_err;
    assign u_rel.ni_fire[ep_router(Cfg, e)]    = fire;
  end

  for (genvar e = NumEp; e < int'(MaxRouters); e++) begin : gen_no_ep
    assign u_mon.inj_valid[e]  = '0;
    assign u_mon.inj_credit[e] = '0;
    assign u_mon.ej_valid[e]   = '0;
    assign u_mon.ej_credit[e]  = '0;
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
    for (int unsigned e = 0; e < NumEp; e++) t.connect(ni_bus[e]);
    t.start();
    while (!rst_n) @(posedge clk);
    repeat (5) @(posedge clk);
    $display("rel net bench: configuration %0d, %0d routers, %0d endpoints", CfgSel, NumRouters,
             NumEp);
    t.run();
    repeat (10) @(posedge clk);
    if (t.errors == 0) $display("TEST PASSED");
    else begin
      $error("%0d errors", t.errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles without the end of the test", MaxCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
