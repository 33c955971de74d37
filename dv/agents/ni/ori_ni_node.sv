// ori_ni_node: bench harness of one AXI network interface, a manager interface (IsMi = 1:
// ori_ni_mi behind the AXI adapter from the manager agent's ori_axi_if) or a subordinate
// interface (IsMi = 0: ori_ni_si in front of the AXI adapter to the subordinate agent's
// ori_axi_if), with ori_ni_axi_check on its AXI port. At an MI the burst and WLAST rules are on
// only when Strict is 1 (the MI tests break them on purpose) and the flit port rule holds at its
// injection side (a valid flit is held until taken, unchanged); at an SI every rule is on (the
// SI must issue legal bursts). Control and observation (reset, timebase, timeout limits,
// quiesce, node registers, fence clear, events, idle, status) through ori_ni_ctl_if. The class
// channels go to an ori_ni_flit_port (network benches) or to an ori_ni_if adapter (unit
// benches). perf_o carries the MI's performance events (zero at an SI). Wires only.
module ori_ni_node #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  bit            IsMi      = 1'b1,
    parameter  int unsigned   NodeId    = 0,
    parameter  bit            Lite      = 1'b0,
    parameter  bit            Strict    = 1'b0,
    parameter  type           axi_req_t = logic,
    parameter  type           axi_rsp_t = logic,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   NumCls    = ori_pkg::NumClasses
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // AXI agent: a manager (IsMi) or a subordinate
           ori_axi_if                      bus,
    // Control and observation
           ori_ni_ctl_if                   ctl,
    // Class channels toward the network
    output logic              [NumCls-1:0] inj_valid_o,
    input  logic              [NumCls-1:0] inj_ready_i,
    output ni_flit_t          [NumCls-1:0] inj_flit_o,
    input  logic              [NumCls-1:0] ej_valid_i,
    output logic              [NumCls-1:0] ej_ready_o,
    input  ni_flit_t          [NumCls-1:0] ej_flit_i,
    // Performance events of the MI
    output ori_pkg::mi_perf_t              perf_o
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned UserW = Cfg.axi_user_w;

  axi_req_t          axi_req;
  axi_rsp_t          axi_rsp;
  ori_pkg::ni_evt_t  evt;
  ori_pkg::ni_stat_t stat;
  logic              quiesce_ack;
  logic              idle;

  assign ctl.evt         = evt;
  assign ctl.stat        = stat;
  assign ctl.quiesce_ack = quiesce_ack;
  assign ctl.idle        = idle;

  if (IsMi) begin : gen_mi
    ori_axi_if_req_adapter #(
        .AddrW    (AddrW),
        .DataW    (DataW),
        .IdW      (IdW),
        .UserW    (UserW),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_axi_adapter (
        .bus      (bus),
        .axi_req_o(axi_req),
        .axi_rsp_i(axi_rsp)
    );

    ori_ni_mi #(
        .Cfg      (Cfg),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_mi (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .axi_req_i      (axi_req),
        .axi_rsp_o      (axi_rsp),
        .inj_valid_o    (inj_valid_o),
        .inj_ready_i    (inj_ready_i),
        .inj_flit_o     (inj_flit_o),
        .ej_valid_i     (ej_valid_i),
        .ej_ready_o     (ej_ready_o),
        .ej_flit_i      (ej_flit_i),
        .node_req_i     (ctl.node_req),
        .node_rsp_o     (ctl.node_rsp),
        .timeout_tick_i (ctl.timeout_tick),
        .timeout_limit_i(ctl.timeout_limit),
        .quiesce_req_i  (ctl.quiesce_req),
        .quiesce_ack_o  (quiesce_ack),
        .idle_o         (idle),
        .perf_o         (perf_o),
        .stat_o         (stat),
        .evt_o          (evt)
    );

    for (genvar c = 0; c < NumCls; c++) begin : gen_flit_chk
      inj_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          inj_valid_o[c] && !inj_ready_i[c] |=> inj_valid_o[c] && $stable(
          inj_flit_o[c]
      ))
      else $error("MI %0d class %0d: injection flit dropped or changed while not ready", NodeId, c);
    end
  end else begin : gen_si
    ori_ni_si #(
        .Cfg      (Cfg),
        .Lite     (Lite),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .ni_flit_t(ni_flit_t)
    ) u_si (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .axi_req_o          (axi_req),
        .axi_rsp_i          (axi_rsp),
        .inj_valid_o        (inj_valid_o),
        .inj_ready_i        (inj_ready_i),
        .inj_flit_o         (inj_flit_o),
        .ej_valid_i         (ej_valid_i),
        .ej_ready_o         (ej_ready_o),
        .ej_flit_i          (ej_flit_i),
        .timeout_tick_i     (ctl.timeout_tick),
        .sub_timeout_limit_i(ctl.sub_timeout_limit),
        .quiesce_req_i      (ctl.quiesce_req),
        .quiesce_ack_o      (quiesce_ack),
        .idle_o             (idle),
        .fence_clear_i      (ctl.fence_clear),
        .stat_o             (stat),
        .evt_o              (evt)
    );

    ori_axi_if_rsp_adapter #(
        .AddrW    (AddrW),
        .DataW    (DataW),
        .IdW      (IdW),
        .UserW    (UserW),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_axi_adapter (
        .bus      (bus),
        .axi_req_i(axi_req),
        .axi_rsp_o(axi_rsp)
    );

    assign perf_o = '0;
  end

  ori_ni_axi_check #(
      .AddrW      (AddrW),
      .DataW      (DataW),
      .IdW        (IdW),
      .UserW      (UserW),
      .Lite       (Lite),
      .CheckBurst (IsMi ? Strict : 1'b1),
      .CheckWlast (IsMi ? Strict : 1'b1),
      .MaxOutPerId((!IsMi && Lite) ? 256 : 16),
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t)
  ) u_axi_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni && ctl.ep_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
  );

endmodule
