// tb: bench of ori_ni_mi in the network (AXI network interface specification, network
// document): the MI at router NodeId with its ori_ni_flit_port, ori_network of the
// configuration, and at every SI router an ori_ni_flit_port served by an SI-side emulator
// (network mode of ori_mi_si_emu) through ori_mi_flit_if; the other endpoints' flit ports are
// idle. The AXI port is driven by the manager agent and checked by ori_axi_checker (burst and
// WLAST rules off, broken on purpose). Event pulses are compared with the scoreboard as in the
// unit bench (counted in ori_mi_ctl_if; the timeout limit is 1000 ticks of 64 cycles, and no
// timeout, late_drop or discard event may occur). Parameters: CfgSel, NodeId (an MI router).
// Plusarg +mi_test=random|directed|stream|reset. Clock period 2 ns; a watchdog ends a hung run with
// TEST FAILED.
`include "ori_typedef.svh"
`include "ori_axi_typedef.svh"

module tb #(
    parameter int unsigned CfgSel = 0,
    parameter int unsigned NodeId = 0,
    parameter bit          Lite   = 1'b0
);

  import ori_mi_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned NumEp = ori_pkg::num_ep(Cfg);
  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;

  `ORI_TYPEDEF_NOC(ori, Cfg)
  `ORI_TYPEDEF_AXI(ori_axi, AddrW, DataW, IdW, UserW)

  logic                            clk = 1'b0;
  logic                            rst_n;
  ori_axi_req_t                    axi_req;
  ori_axi_rsp_t                    axi_rsp;
  logic               [NumCls-1:0] inj_valid;
  logic               [NumCls-1:0] inj_ready;
  ori_ni_flit_t       [NumCls-1:0] inj_flit;
  logic               [NumCls-1:0] ej_valid;
  logic               [NumCls-1:0] ej_ready;
  ori_ni_flit_t       [NumCls-1:0] ej_flit;
  ori_pkg::node_req_t              node_req;
  ori_pkg::node_rsp_t              node_rsp;
  ori_pkg::ni_evt_t                evt;

  always #1ns clk = ~clk;

  ori_mi_ctl_if ctl (.clk_i(clk));
  ori_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = ctl.rst_n;

  ori_axi_if_req_adapter #(
      .AddrW    (AddrW),
      .DataW    (DataW),
      .IdW      (IdW),
      .UserW    (UserW),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t)
  ) u_axi_adapter (
      .bus      (axi),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  assign node_req     = ctl.node_req;
  assign ctl.node_rsp = node_rsp;
  assign ctl.evt      = evt;

  ori_link_fwd_t         [     NumEp-1:0]               ep_to_net_fwd;
  ori_link_bwd_t         [     NumEp-1:0]               net_to_ep_bwd;
  ori_link_fwd_t         [     NumEp-1:0]               net_to_ep_fwd;
  ori_link_bwd_t         [     NumEp-1:0]               ep_to_net_bwd;
  ori_pkg::node_req_t    [NumRouters-1:0]               net_node_req;
  ori_pkg::node_rsp_t    [NumRouters-1:0]               net_node_rsp;
  ori_pkg::err_evt_t     [NumRouters-1:0][NumPorts-1:0] net_hdr_err;
  ori_pkg::err_evt_t     [NumRouters-1:0][NumPorts-1:0] net_pl_err;
  ori_pkg::err_evt_t     [     NumEp-1:0]               ep_hdr_err;
  ori_pkg::err_evt_t     [     NumEp-1:0]               ep_pl_err;
  virtual ori_mi_flit_if                                si_vif        [NumEp];

  assign net_node_req = '0;

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t)
  ) u_network (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ep_fwd_i  (ep_to_net_fwd),
      .ep_bwd_o  (net_to_ep_bwd),
      .ep_fwd_o  (net_to_ep_fwd),
      .ep_bwd_i  (ep_to_net_bwd),
      .node_req_i(net_node_req),
      .node_rsp_o(net_node_rsp),
      .hdr_err_o (net_hdr_err),
      .pl_err_o  (net_pl_err)
  );

  // Endpoint e sits at router ep_router(Cfg, e): the MI under test, an SI emulator, or idle.
  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    logic         [NumCls-1:0] port_inj_valid;
    logic         [NumCls-1:0] port_inj_ready;
    ori_ni_flit_t [NumCls-1:0] port_inj_flit;
    logic         [NumCls-1:0] port_ej_valid;
    logic         [NumCls-1:0] port_ej_ready;
    ori_ni_flit_t [NumCls-1:0] port_ej_flit;

    ori_mi_flit_if u_fl (
        .clk_i (clk),
        .rst_ni(rst_n)
    );

    if (Router == NodeId) begin : gen_mi
      assign port_inj_valid = inj_valid;
      assign inj_ready      = port_inj_ready;
      assign port_inj_flit  = inj_flit;
      assign ej_valid       = port_ej_valid;
      assign port_ej_ready  = ej_ready;
      assign ej_flit        = port_ej_flit;
    end else if (ori_pkg::is_si(Cfg.ep[Router])) begin : gen_si
      // The emulator takes the port's ejection as its "inj" side and injects on its "ej" side.
      for (genvar c = 0; c < NumCls; c++) begin : gen_cls
        assign u_fl.inj_valid[c]        = port_ej_valid[c];
        assign u_fl.inj_head[c]         = port_ej_flit[c].head;
        assign u_fl.inj_tail[c]         = port_ej_flit[c].tail;
        assign u_fl.inj_node[c]         = ori_pkg::MaxNodeW'(port_ej_flit[c].node);
        assign u_fl.inj_payload[c]      = 128'(port_ej_flit[c].payload);
        assign port_ej_ready[c]         = u_fl.inj_ready[c];
        assign port_inj_valid[c]        = u_fl.ej_valid[c];
        assign port_inj_flit[c].head    = u_fl.ej_head[c];
        assign port_inj_flit[c].tail    = u_fl.ej_tail[c];
        assign port_inj_flit[c].poison  = u_fl.ej_poison[c];
        assign port_inj_flit[c].node    = u_fl.ej_node[c][NodeW-1:0];
        assign port_inj_flit[c].payload = u_fl.ej_payload[c][FlitW-1:0];
        assign u_fl.ej_ready[c]         = port_inj_ready[c];
      end
      initial si_vif[e] = u_fl;
    end else begin : gen_idle
      assign port_inj_valid = '0;
      assign port_inj_flit  = '0;
      assign port_ej_ready  = '1;
    end

    ori_ni_flit_port #(
        .Cfg       (Cfg),
        .NodeId    (Router),
        .hdr_t     (ori_hdr_t),
        .flit_t    (ori_flit_t),
        .link_fwd_t(ori_link_fwd_t),
        .link_bwd_t(ori_link_bwd_t),
        .ni_flit_t (ori_ni_flit_t)
    ) u_flit_port (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .inj_valid_i(port_inj_valid),
        .inj_ready_o(port_inj_ready),
        .inj_flit_i (port_inj_flit),
        .ej_valid_o (port_ej_valid),
        .ej_ready_i (port_ej_ready),
        .ej_flit_o  (port_ej_flit),
        .out_fwd_o  (ep_to_net_fwd[e]),
        .out_bwd_i  (net_to_ep_bwd[e]),
        .in_fwd_i   (net_to_ep_fwd[e]),
        .in_bwd_o   (ep_to_net_bwd[e]),
        .hdr_err_o  (ep_hdr_err[e]),
        .pl_err_o   (ep_pl_err[e])
    );
  end

  // No bit error is injected: any error event of the network or a flit port fails the test.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumRouters; r++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (net_hdr_err[r][p].kind != ori_pkg::ErrNone ||
              net_pl_err[r][p].kind != ori_pkg::ErrNone) begin
            $error("error event at router %0d port %0d", r, p);
          end
        end
      end
      for (int e = 0; e < NumEp; e++) begin
        if (ep_hdr_err[e].kind != ori_pkg::ErrNone || ep_pl_err[e].kind != ori_pkg::ErrNone) begin
          $error("error event at endpoint %0d", e);
        end
      end
    end
  end

  ori_ni_mi #(
      .Cfg      (Cfg),
      .NodeId   (NodeId),
      .Lite     (Lite),
      .axi_req_t(ori_axi_req_t),
      .axi_rsp_t(ori_axi_rsp_t),
      .ni_flit_t(ori_ni_flit_t)
  ) u_dut (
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
      .node_req_i     (node_req),
      .node_rsp_o     (node_rsp),
      .timeout_tick_i (ctl.timeout_tick),
      .timeout_limit_i(ctl.timeout_limit),
      .evt_o          (evt)
  );

  ori_axi_checker #(
      .AddrW     (AddrW),
      .DataW     (DataW),
      .IdW       (IdW),
      .UserW     (UserW),
      .Lite      (Lite),
      .CheckBurst(1'b0),
      .CheckWlast(1'b0)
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

  // Flit port rules at the MI's boundary: a valid injection flit is held until taken, unchanged.
  for (genvar c = 0; c < NumCls; c++) begin : gen_flit_chk
    inj_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        inj_valid[c] && !inj_ready[c] |=> inj_valid[c] && $stable(
        inj_flit[c]
    ))
    else $error("class %0d: injection flit dropped or changed while not ready", c);
  end

  initial begin
    ori_mi_env           env;
    ori_mi_base_test     test;
    ori_mi_random_test   t_random;
    ori_mi_directed_test t_directed;
    ori_mi_stream_test   t_stream;
    ori_mi_reset_test    t_reset;
    string               name;
    int unsigned         errs;
    ctl.rst_n         = 1'b0;
    ctl.prescale      = 63;
    ctl.timeout_limit = ori_pkg::TimeoutW'(1000);
    if (!$value$plusargs("mi_test=%s", name)) name = "random";
    env = new(axi, si_vif[0], ctl, Cfg, int'(CfgSel), Lite);
    for (int e = 0; e < NumEp; e++) begin
      if (si_vif[e] != null) env.add_si(si_vif[e], int'(ori_pkg::ep_router(Cfg, e)), NodeId);
    end
    fork
      env.run();
    join_none
    case (name)
      "random": begin
        t_random = new(env, ctl);
        test     = t_random;
      end
      "directed": begin
        t_directed = new(env, ctl);
        test       = t_directed;
      end
      "stream": begin
        t_stream = new(env, ctl);
        test     = t_stream;
      end
      "reset": begin
        t_reset = new(env, ctl);
        test    = t_reset;
      end
      default: $fatal(1, "unknown +mi_test=%s", name);
    endcase
    test.run();
    errs = test.errors + env.errors();
    $display(
        "events: proto_err %0d decerr %0d poison_rsp %0d discard %0d timeout %0d late_drop %0d",
        ctl.n_proto, ctl.n_decerr, ctl.n_poison, ctl.n_discard, ctl.n_timeout, ctl.n_late_drop);
    if (name != "reset") begin
      if (ctl.n_decerr != env.sb.n_decerr) begin
        $error("%0d DECERR events, %0d DECERR transactions", ctl.n_decerr, env.sb.n_decerr);
        errs++;
      end
      if (ctl.n_proto != env.sb.n_slverr + env.sb.n_wlast_bad) begin
        $error("%0d protocol-error events, %0d illegal bursts and %0d WLAST mismatches",
               ctl.n_proto, env.sb.n_slverr, env.sb.n_wlast_bad);
        errs++;
      end
      if (ctl.n_discard != 0 || ctl.n_timeout != 0 || ctl.n_late_drop != 0) begin
        $error("%0d discard, %0d timeout and %0d late_drop events, none expected", ctl.n_discard,
               ctl.n_timeout, ctl.n_late_drop);
        errs++;
      end
    end
    ori_tb_util_pkg::ori_tb_finish(errs);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: no verdict after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
