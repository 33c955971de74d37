// tb: bench of ori_ni_mi in the network (AXI network interface specification, network
// document). ori_ni_fabric holds ori_network and one ori_ni_flit_port per endpoint; the MI
// under test (ori_ni_node, IsMi) sits at router NodeId; every other endpoint gets an ori_ni_if
// through ori_ni_if_adapter, served by an SI-side emulator (network mode of ori_mi_si_emu) at
// an SI router, or by a background traffic agent (ori_ni_source and ori_ni_sink, driven by
// ori_mi_bg_traffic) at a router whose bit is set in BgMask and at the other MI routers.
// Background packets go only between background endpoints, so they share routers and links
// with the MI's traffic without reaching an emulator. No bit error is injected (ori_ni_fabric
// reports any error event). Reset, timebase and event counts are in ori_ni_ctl_if; the test is
// chosen by ori_mi_runner. Parameters: CfgSel, NodeId (an MI router), BgMask; the run-time
// argument +mi_bg_mask=<hex> replaces BgMask, so that tests that differ only in it share one
// build. Clock period 2 ns; a watchdog ends a hung run with TEST FAILED.
`include "ori_typedef.svh"
`include "ori_axi_typedef.svh"

module tb #(
    parameter int unsigned        CfgSel = 0,
    parameter int unsigned        NodeId = 0,
    parameter bit                 Lite   = 1'b0,
    parameter logic        [31:0] BgMask = '0
);

  import ori_mi_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned WatchdogCycles = 3000000;

  // Routers whose SI is replaced by a background traffic agent: BgMask, or +mi_bg_mask.
  function automatic logic [31:0] bg_mask();
    logic [31:0] mask;
    mask = BgMask;
    void'($value$plusargs("mi_bg_mask=%h", mask));
    return mask;
  endfunction

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic              [NumEp-1:0][NumCls-1:0] inj_valid;
  logic              [NumEp-1:0][NumCls-1:0] inj_ready;
  ori_ni_flit_t      [NumEp-1:0][NumCls-1:0] inj_flit;
  logic              [NumEp-1:0][NumCls-1:0] ej_valid;
  logic              [NumEp-1:0][NumCls-1:0] ej_ready;
  ori_ni_flit_t      [NumEp-1:0][NumCls-1:0] ej_flit;
  int unsigned                               err_cnt;
  ori_pkg::mi_perf_t                         perf;
  virtual ori_ni_if                          si_vif     [NumEp];
  virtual ori_ni_if                          bg_vif     [NumEp];

  always #1ns clk = ~clk;

  ori_ni_ctl_if ctl (.clk_i(clk));
  ori_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = ctl.rst_n;

  ori_ni_fabric #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t),
      .ni_flit_t (ori_ni_flit_t)
  ) u_fabric (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .inj_valid_i(inj_valid),
      .inj_ready_o(inj_ready),
      .inj_flit_i (inj_flit),
      .ej_valid_o (ej_valid),
      .ej_ready_i (ej_ready),
      .ej_flit_o  (ej_flit),
      .err_cnt_o  (err_cnt)
  );

  // Endpoint e sits at router ep_router(Cfg, e): the MI under test, an SI emulator or a
  // background agent.
  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    if (Router == NodeId) begin : gen_mi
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
          .inj_valid_o(inj_valid[e]),
          .inj_ready_i(inj_ready[e]),
          .inj_flit_o (inj_flit[e]),
          .ej_valid_i (ej_valid[e]),
          .ej_ready_o (ej_ready[e]),
          .ej_flit_i  (ej_flit[e]),
          .perf_o     (perf)
      );
    end else begin : gen_agent
      ori_ni_if u_fl (
          .clk_i (clk),
          .rst_ni(rst_n)
      );
      ori_ni_if_adapter #(
          .NodeW    (ori_pkg::node_w(Cfg)),
          .DataW    (Cfg.flit_data_w),
          .ni_flit_t(ori_ni_flit_t)
      ) u_adapter (
          .bus        (u_fl),
          .inj_valid_o(inj_valid[e]),
          .inj_ready_i(inj_ready[e]),
          .inj_flit_o (inj_flit[e]),
          .ej_valid_i (ej_valid[e]),
          .ej_ready_o (ej_ready[e]),
          .ej_flit_i  (ej_flit[e])
      );
      if (ori_pkg::is_si(Cfg.ep[Router])) begin : gen_si
        initial begin
          if (bg_mask() [Router]) bg_vif[e] = u_fl;
          else si_vif[e] = u_fl;
        end
      end else begin : gen_bg
        initial bg_vif[e] = u_fl;
      end
    end
  end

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
    #1ps;
    env = new(axi, null, ctl, Cfg, int'(CfgSel), Lite);
    env.set_node(int'(NodeId));
    for (int e = 0; e < NumEp; e++) begin
      if (si_vif[e] != null) env.add_si(si_vif[e], int'(ori_pkg::ep_router(Cfg, e)), NodeId);
      if (bg_vif[e] != null) env.bg.add(bg_vif[e], int'(ori_pkg::ep_router(Cfg, e)));
    end
    fork
      env.run();
    join_none
    runner = new(env, ctl);
    runner.run(errs);
    ori_tb_util_pkg::ori_tb_finish(errs);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
