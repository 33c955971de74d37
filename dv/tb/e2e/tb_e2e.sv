// tb: end-to-end bench. ori_network of the configuration with, at every MI router, ori_ni_mi
// and ori_ni_flit_port behind an AXI manager agent, and at every SI router ori_ni_si and
// ori_ni_flit_port in front of a memory-backed subordinate agent (AXI4-Lite agents where the
// configuration has Lite interfaces). ori_axi_checker watches every AXI port (burst legality
// only at the SIs: the managers send illegal bursts on purpose); ori_e2e_ovt_mon counts W
// packets that reach an SI ahead of their AW. The timeout timebase and the event counts are in
// ori_e2e_ctl_if (limit 1000 ticks of 64 cycles unless the test sets another). Parameter
// CfgSel (ori_cfg_pkg::cfg_by_index); plusarg +e2e_test=random|lite|timeout. Clock period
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
  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, AddrW, DataW, IdW, UserW)

  logic                                                       clk = 1'b0;
  logic                                                       rst_n;
  ori_link_fwd_t      [     NumEp-1:0]                        ep_fwd_to_net;
  ori_link_bwd_t      [     NumEp-1:0]                        ep_bwd_from_net;
  ori_link_fwd_t      [     NumEp-1:0]                        ep_fwd_from_net;
  ori_link_bwd_t      [     NumEp-1:0]                        ep_bwd_to_net;
  ori_pkg::node_req_t [NumRouters-1:0]                        node_req;
  ori_pkg::node_rsp_t [NumRouters-1:0]                        node_rsp;
  ori_pkg::err_evt_t  [NumRouters-1:0][ori_pkg::NumPorts-1:0] hdr_err;
  ori_pkg::err_evt_t  [NumRouters-1:0][ori_pkg::NumPorts-1:0] pl_err;
  int unsigned                                                overtakes       [NumEp];
  virtual ori_axi_if                                          axi_vif         [NumEp];

  always #1ns clk = ~clk;

  ori_e2e_ctl_if ctl (.clk_i(clk));

  assign node_req = '0;

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t)
  ) u_net (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ep_fwd_i  (ep_fwd_to_net),
      .ep_bwd_o  (ep_bwd_from_net),
      .ep_fwd_o  (ep_fwd_from_net),
      .ep_bwd_i  (ep_bwd_to_net),
      .node_req_i(node_req),
      .node_rsp_o(node_rsp),
      .hdr_err_o (hdr_err),
      .pl_err_o  (pl_err)
  );

  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    localparam ori_pkg::ep_e Kind = Cfg.ep[Router];
    localparam bit IsLite = (Kind == ori_pkg::EpMiAxiLite) || (Kind == ori_pkg::EpSiAxiLite);

    logic              [NumCls-1:0] inj_valid;
    logic              [NumCls-1:0] inj_ready;
    ori_ni_flit_t      [NumCls-1:0] inj_flit;
    logic              [NumCls-1:0] ej_valid;
    logic              [NumCls-1:0] ej_ready;
    ori_ni_flit_t      [NumCls-1:0] ej_flit;
    ori_axi_req_t                   axi_req;
    ori_axi_rsp_t                   axi_rsp;
    ori_pkg::err_evt_t              port_hdr_err;
    ori_pkg::err_evt_t              port_pl_err;
    ori_pkg::ni_evt_t               evt;

    ori_axi_if bus (
        .clk_i (clk),
        .rst_ni(rst_n)
    );

    initial axi_vif[e] = bus;

    ori_ni_flit_port #(
        .Cfg       (Cfg),
        .NodeId    (Router),
        .hdr_t     (ori_hdr_t),
        .flit_t    (ori_flit_t),
        .link_fwd_t(ori_link_fwd_t),
        .link_bwd_t(ori_link_bwd_t),
        .ni_flit_t (ori_ni_flit_t)
    ) u_port (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .inj_valid_i(inj_valid),
        .inj_ready_o(inj_ready),
        .inj_flit_i (inj_flit),
        .ej_valid_o (ej_valid),
        .ej_ready_i (ej_ready),
        .ej_flit_o  (ej_flit),
        .out_fwd_o  (ep_fwd_to_net[e]),
        .out_bwd_i  (ep_bwd_from_net[e]),
        .in_fwd_i   (ep_fwd_from_net[e]),
        .in_bwd_o   (ep_bwd_to_net[e]),
        .hdr_err_o  (port_hdr_err),
        .pl_err_o   (port_pl_err)
    );

    if (ori_pkg::is_mi(Kind)) begin : g_mi
      ori_pkg::node_rsp_t node_rsp_mi;

      ori_axi_if_req_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_axi_req_t),
          .axi_rsp_t(ori_axi_rsp_t)
      ) u_adapter (
          .bus      (bus),
          .axi_req_o(axi_req),
          .axi_rsp_i(axi_rsp)
      );

      ori_ni_mi #(
          .Cfg      (Cfg),
          .NodeId   (Router),
          .Lite     (IsLite),
          .axi_req_t(ori_axi_req_t),
          .axi_rsp_t(ori_axi_rsp_t),
          .ni_flit_t(ori_ni_flit_t)
      ) u_mi (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .axi_req_i      (axi_req),
          .axi_rsp_o      (axi_rsp),
          .inj_valid_o    (inj_valid),
          .inj_ready_i    (inj_ready),
          .inj_flit_o     (inj_flit),
          .ej_valid_i     (ej_valid),
          .ej_ready_o     (ej_ready),
          .ej_flit_i      (ej_flit),
          .node_req_i     ('0),
          .node_rsp_o     (node_rsp_mi),
          .timeout_tick_i (ctl.timeout_tick),
          .timeout_limit_i(ctl.timeout_limit),
          .evt_o          (evt)
      );

      assign overtakes[e] = 0;
    end else begin : g_si
      ori_axi_if_rsp_adapter #(
          .AddrW    (AddrW),
          .DataW    (DataW),
          .IdW      (IdW),
          .UserW    (UserW),
          .axi_req_t(ori_axi_req_t),
          .axi_rsp_t(ori_axi_rsp_t)
      ) u_adapter (
          .bus      (bus),
          .axi_req_i(axi_req),
          .axi_rsp_o(axi_rsp)
      );

      ori_ni_si #(
          .Cfg      (Cfg),
          .NodeId   (Router),
          .Lite     (IsLite),
          .axi_req_t(ori_axi_req_t),
          .axi_rsp_t(ori_axi_rsp_t),
          .ni_flit_t(ori_ni_flit_t)
      ) u_si (
          .clk_i          (clk),
          .rst_ni         (rst_n),
          .axi_req_o      (axi_req),
          .axi_rsp_i      (axi_rsp),
          .inj_valid_o    (inj_valid),
          .inj_ready_i    (inj_ready),
          .inj_flit_o     (inj_flit),
          .ej_valid_i     (ej_valid),
          .ej_ready_o     (ej_ready),
          .ej_flit_i      (ej_flit),
          .timeout_tick_i (ctl.timeout_tick),
          .timeout_limit_i(ctl.timeout_limit),
          .evt_o          (evt)
      );

      ori_e2e_ovt_mon #(
          .NodeW(NodeW)
      ) u_ovt (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .req_valid_i(ej_valid[ori_pkg::MsgReq]),
          .req_ready_i(ej_ready[ori_pkg::MsgReq]),
          .req_head_i (ej_flit[ori_pkg::MsgReq].head),
          .req_type_i (ej_flit[ori_pkg::MsgReq].payload[0]),
          .req_node_i (ej_flit[ori_pkg::MsgReq].node),
          .w_valid_i  (ej_valid[ori_pkg::MsgWdata]),
          .w_ready_i  (ej_ready[ori_pkg::MsgWdata]),
          .w_head_i   (ej_flit[ori_pkg::MsgWdata].head),
          .w_node_i   (ej_flit[ori_pkg::MsgWdata].node),
          .overtakes_o(overtakes[e])
      );
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (evt.timeout) ctl.n_timeout[e]++;
        if (evt.late_drop) ctl.n_late_drop[e]++;
        if (evt.discard) ctl.n_discard[e]++;
      end
    end

    ori_axi_checker #(
        .AddrW      (AddrW),
        .DataW      (DataW),
        .IdW        (IdW),
        .UserW      (UserW),
        .Lite       (IsLite),
        .CheckBurst (ori_pkg::is_si(Kind)),
        .MaxOutPerId((Kind == ori_pkg::EpSiAxiLite) ? 256 : 16)
    ) u_checker (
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
  end

  initial begin
    string                       mode;
    int unsigned                 ovt;
    int unsigned                 errors;
    ori_e2e_tb_pkg::ori_e2e_test test;
    rst_n = 1'b0;
    if (!$value$plusargs("e2e_test=%s", mode)) mode = "random";
    $display("end-to-end bench: configuration %0d, %0d endpoints, mode %s", CfgSel, NumEp, mode);
    #1ns;
    test = new(Cfg, CfgSel, ctl);
    for (int unsigned e = 0; e < NumEp; e++) test.add_ep(ori_pkg::ep_router(Cfg, e), axi_vif[e]);
    test.start();
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    test.run(mode);
    ovt = 0;
    foreach (overtakes[e]) ovt += overtakes[e];
    $display("RESULT e2e_w_ahead_of_aw %0d packets target >= 1", ovt);
    errors = test.errors();
    $display("events: %0d timeout, %0d late_drop, %0d discard", ctl.total(ctl.n_timeout),
             ctl.total(ctl.n_late_drop), ctl.total(ctl.n_discard));
    if (mode != "timeout" && ctl.total(
            ctl.n_timeout
        ) + ctl.total(
            ctl.n_late_drop
        ) + ctl.total(
            ctl.n_discard
        ) != 0) begin
      $error("timeout, late_drop or discard events without a lost packet");
      errors++;
    end
    if (ovt == 0) begin
      $error("no W packet reached an SI ahead of its AW");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d check(s) failed", errors);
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
