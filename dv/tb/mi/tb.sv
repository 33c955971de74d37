// tb: unit bench of ori_ni_mi (AXI network interface specification, "Manager interface").
// The AXI port is driven by the manager agent through ori_axi_if and checked by
// ori_axi_checker (burst legality and WLAST rules off: the tests break them on purpose); the
// NI flit port is served by the SI-side emulator through ori_mi_flit_if. The node register
// port and the timeout timebase are driven from ori_mi_ctl_if (reset address map; timeout
// limit 1000 ticks of 64 cycles unless a test sets another). Event pulses are counted in
// ori_mi_ctl_if and compared with the scoreboard's DECERR and protocol-error counts; outside
// the timeout test no timeout, late_drop or discard event may occur. Parameters: CfgSel
// (ori_cfg_pkg::cfg_by_index and the model's configuration index), NodeId, Lite. Plusarg
// +mi_test=random|directed|stream|reset|timeout|region. Clock period 2 ns; a watchdog ends a
// hung run with TEST FAILED.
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
  ori_mi_flit_if fl (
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

  for (genvar c = 0; c < NumCls; c++) begin : gen_cls
    assign fl.inj_valid[c]    = inj_valid[c];
    assign fl.inj_head[c]     = inj_flit[c].head;
    assign fl.inj_tail[c]     = inj_flit[c].tail;
    assign fl.inj_node[c]     = ori_pkg::MaxNodeW'(inj_flit[c].node);
    assign fl.inj_payload[c]  = 128'(inj_flit[c].payload);
    assign inj_ready[c]       = fl.inj_ready[c];
    assign ej_valid[c]        = fl.ej_valid[c];
    assign ej_flit[c].head    = fl.ej_head[c];
    assign ej_flit[c].tail    = fl.ej_tail[c];
    assign ej_flit[c].poison  = fl.ej_poison[c];
    assign ej_flit[c].node    = fl.ej_node[c][NodeW-1:0];
    assign ej_flit[c].payload = fl.ej_payload[c][FlitW-1:0];
    assign fl.ej_ready[c]     = ej_ready[c];
  end

  assign node_req     = ctl.node_req;
  assign ctl.node_rsp = node_rsp;
  assign ctl.evt      = evt;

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

  // Flit port rules at the boundary: a valid injection flit is held until taken, unchanged.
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
    ori_mi_timeout_test  t_timeout;
    ori_mi_region_test   t_region;
    string               name;
    int unsigned         errs;
    ctl.rst_n         = 1'b0;
    ctl.prescale      = 63;
    ctl.timeout_limit = ori_pkg::TimeoutW'(1000);
    if (!$value$plusargs("mi_test=%s", name)) name = "random";
    env = new(axi, fl, ctl, Cfg, int'(CfgSel), Lite);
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
      "timeout": begin
        t_timeout = new(env, ctl);
        test      = t_timeout;
      end
      "region": begin
        t_region = new(env, ctl);
        test     = t_region;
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
    end
    if (name != "reset" && name != "timeout") begin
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
