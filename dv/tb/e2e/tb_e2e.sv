// tb: end-to-end bench. ori_ni_fabric (ori_network and a flit port per endpoint) with, at every
// MI router, ori_ni_node (an MI) behind an AXI manager agent, and at every SI router
// ori_ni_node (an SI) in front of a memory-backed subordinate agent (AXI4-Lite agents where the
// configuration has Lite interfaces); the node harnesses hold the AXI checkers (burst legality
// only at the SIs: the managers send illegal bursts on purpose). ori_e2e_ovt_mon counts W
// packets that reach an SI ahead of their AW. The timeout timebase and limits are set in
// ori_e2e_ctl_if (MI limit 1000, SI subordinate limit 512 ticks of 64 cycles unless the test
// sets others) and copied to each endpoint's ori_ni_ctl_if; the event counts per endpoint are
// kept in ori_e2e_ctl_if. Parameter
// CfgSel (ori_cfg_pkg::cfg_by_index); plusarg +e2e_test=random|lite|timeout (ori_e2e_test),
// fence (ori_e2e_fence_test). Clock period
// 2 ns; a watchdog ends a hung run with TEST FAILED.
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
    parameter int unsigned CfgSel = 0
);

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, AddrW, DataW, IdW, UserW)

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic              [NumEp-1:0][NumCls-1:0] inj_valid;
  logic              [NumEp-1:0][NumCls-1:0] inj_ready;
  ori_ni_flit_t      [NumEp-1:0][NumCls-1:0] inj_flit;
  logic              [NumEp-1:0][NumCls-1:0] ej_valid;
  logic              [NumEp-1:0][NumCls-1:0] ej_ready;
  ori_ni_flit_t      [NumEp-1:0][NumCls-1:0] ej_flit;
  int unsigned                               err_cnt;
  int unsigned                               overtakes  [NumEp];
  virtual ori_axi_if                         axi_vif    [NumEp];

  always #1ns clk = ~clk;

  ori_e2e_ctl_if ctl (.clk_i(clk));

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

  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    localparam ori_pkg::ep_e Kind = Cfg.ep[Router];
    localparam bit IsLite = (Kind == ori_pkg::EpMiAxiLite) || (Kind == ori_pkg::EpSiAxiLite);

    ori_axi_if bus (
        .clk_i (clk),
        .rst_ni(rst_n)
    );
    ori_ni_ctl_if u_ctl (.clk_i(clk));

    initial axi_vif[e] = bus;

    // The bench-wide timebase and limits, copied to the endpoint's control interface (every
    // endpoint's phase counter runs from time zero with the same prescale, so the ticks agree).
    always @(*) begin
      u_ctl.rst_n             = rst_n;
      u_ctl.prescale          = ctl.prescale;
      u_ctl.timeout_limit     = ctl.timeout_limit;
      u_ctl.sub_timeout_limit = ctl.sub_timeout_limit;
      u_ctl.fence_clear       = ctl.fence_clear[e];
      u_ctl.ep_rst_n          = ctl.ep_rst_n[e];
    end

    ori_pkg::mi_perf_t perf;
    ori_ni_node #(
        .Cfg      (Cfg),
        .IsMi     (ori_pkg::is_mi(Kind)),
        .NodeId   (Router),
        .Lite     (IsLite),
        .axi_req_t(ori_axi_req_t),
        .axi_rsp_t(ori_axi_rsp_t),
        .ni_flit_t(ori_ni_flit_t)
    ) u_node (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .bus        (bus),
        .ctl        (u_ctl),
        .inj_valid_o(inj_valid[e]),
        .inj_ready_i(inj_ready[e]),
        .inj_flit_o (inj_flit[e]),
        .ej_valid_i (ej_valid[e]),
        .ej_ready_o (ej_ready[e]),
        .ej_flit_i  (ej_flit[e]),
        .perf_o     (perf)
    );

    if (ori_pkg::is_mi(Kind)) begin : g_mi
      assign overtakes[e] = 0;
    end else begin : g_si
      ori_e2e_ovt_mon #(
          .NodeW(NodeW)
      ) u_ovt (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .req_valid_i(ej_valid[e][ori_pkg::MsgReq]),
          .req_ready_i(ej_ready[e][ori_pkg::MsgReq]),
          .req_head_i (ej_flit[e][ori_pkg::MsgReq].head),
          .req_type_i (ej_flit[e][ori_pkg::MsgReq].payload[0]),
          .req_node_i (ej_flit[e][ori_pkg::MsgReq].node),
          .w_valid_i  (ej_valid[e][ori_pkg::MsgWdata]),
          .w_ready_i  (ej_ready[e][ori_pkg::MsgWdata]),
          .w_head_i   (ej_flit[e][ori_pkg::MsgWdata].head),
          .w_node_i   (ej_flit[e][ori_pkg::MsgWdata].node),
          .overtakes_o(overtakes[e])
      );
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_ctl.evt.timeout) ctl.n_timeout[e]++;
        if (u_ctl.evt.late_drop) ctl.n_late_drop[e]++;
        if (u_ctl.evt.discard) ctl.n_discard[e]++;
        if (u_ctl.evt.lost_rsp) ctl.n_lost_rsp[e]++;
        if (u_ctl.evt.sub_timeout) ctl.n_sub_timeout[e]++;
      end
    end
  end

  initial begin
    string                             mode;
    int unsigned                       ovt;
    int unsigned                       errors;
    ori_e2e_tb_pkg::ori_e2e_test       test;
    ori_e2e_tb_pkg::ori_e2e_fence_test t_fence;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_n = 1'b1;
    rst_n <= #100ps 1'b0;
    if (!$value$plusargs("e2e_test=%s", mode)) mode = "random";
    $display("end-to-end bench: configuration %0d, %0d endpoints, mode %s", CfgSel, NumEp, mode);
    #1ns;
    if (mode == "fence") begin
      t_fence = new(Cfg, CfgSel, ctl);
      test    = t_fence;
    end else begin
      test = new(Cfg, CfgSel, ctl);
    end
    for (int unsigned e = 0; e < NumEp; e++) test.add_ep(ori_pkg::ep_router(Cfg, e), axi_vif[e]);
    test.start();
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    test.run(mode);
    ovt = 0;
    foreach (overtakes[e]) ovt += overtakes[e];
    $display("RESULT e2e_w_ahead_of_aw %0d packets target >= 1", ovt);
    errors = test.errors();
    $display("events: %0d timeout, %0d late_drop, %0d discard, %0d lost_rsp, %0d sub_timeout",
             ctl.total(ctl.n_timeout), ctl.total(ctl.n_late_drop), ctl.total(ctl.n_discard),
             ctl.total(ctl.n_lost_rsp), ctl.total(ctl.n_sub_timeout));
    if (mode != "timeout" && mode != "fence" && ctl.total(
            ctl.n_timeout
        ) + ctl.total(
            ctl.n_late_drop
        ) + ctl.total(
            ctl.n_discard
        ) + ctl.total(
            ctl.n_lost_rsp
        ) + ctl.total(
            ctl.n_sub_timeout
        ) != 0) begin
      $error("timeout, late_drop, discard, lost_rsp or sub_timeout events without a lost packet");
      errors++;
    end
    if (ovt == 0) begin
      $error("no W packet reached an SI ahead of its AW");
      errors++;
    end
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(WatchdogCycles * 2ns);

endmodule
