// ori_ni_fabric: bench harness of the network with its endpoint flit ports: ori_network of the
// configuration and, for every endpoint e (at router ori_pkg::ep_router(Cfg, e)), one
// ori_ni_flit_port whose class channels are the e-th entries of the port arrays. The benches
// connect an NI, an NI-side agent or an emulator to each entry, and nothing else. No bit error
// is injected here: with NoErrors set, any header or payload error event of a router or a flit
// port is reported with $error. err_cnt_o counts the error events since time zero.
// Latency: that of ori_ni_flit_port and ori_network; wires only otherwise.
module ori_ni_fabric #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    parameter  type           ni_flit_t  = logic,
    parameter  bit            NoErrors   = 1'b1,
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumCls     = ori_pkg::NumClasses
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Per endpoint: injection into its flit port (node = destination)
    input  logic        [NumEp-1:0][NumCls-1:0] inj_valid_i,
    output logic        [NumEp-1:0][NumCls-1:0] inj_ready_o,
    input  ni_flit_t    [NumEp-1:0][NumCls-1:0] inj_flit_i,
    // Per endpoint: ejection from its flit port (node = source)
    output logic        [NumEp-1:0][NumCls-1:0] ej_valid_o,
    input  logic        [NumEp-1:0][NumCls-1:0] ej_ready_i,
    output ni_flit_t    [NumEp-1:0][NumCls-1:0] ej_flit_o,
    // Error events seen (routers and flit ports)
    output int unsigned                         err_cnt_o
);

  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;

  link_fwd_t          [     NumEp-1:0]               ep_to_net_fwd;
  link_bwd_t          [     NumEp-1:0]               net_to_ep_bwd;
  link_fwd_t          [     NumEp-1:0]               net_to_ep_fwd;
  link_bwd_t          [     NumEp-1:0]               ep_to_net_bwd;
  ori_pkg::node_req_t [NumRouters-1:0]               net_node_req;
  ori_pkg::node_rsp_t [NumRouters-1:0]               net_node_rsp;
  ori_pkg::err_evt_t  [NumRouters-1:0][NumPorts-1:0] net_hdr_err;
  ori_pkg::err_evt_t  [NumRouters-1:0][NumPorts-1:0] net_pl_err;
  ori_pkg::err_evt_t  [     NumEp-1:0]               ep_hdr_err;
  ori_pkg::err_evt_t  [     NumEp-1:0]               ep_pl_err;
  int unsigned                                       err_cnt;

  assign net_node_req = '0;
  assign err_cnt_o    = err_cnt;

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (hdr_t),
      .flit_t    (flit_t),
      .link_fwd_t(link_fwd_t),
      .link_bwd_t(link_bwd_t)
  ) u_network (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ep_fwd_i  (ep_to_net_fwd),
      .ep_bwd_o  (net_to_ep_bwd),
      .ep_fwd_o  (net_to_ep_fwd),
      .ep_bwd_i  (ep_to_net_bwd),
      .node_req_i(net_node_req),
      .node_rsp_o(net_node_rsp),
      .hdr_err_o (net_hdr_err),
      .pl_err_o  (net_pl_err),
      .inj_fire_o()
  );

  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    ori_ni_flit_port #(
        .Cfg       (Cfg),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t),
        .ni_flit_t (ni_flit_t)
    ) u_flit_port (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .node_i     (ori_strap_pkg::router_strap(Cfg, ori_pkg::ep_router(Cfg, e)).node),
        .inj_valid_i(inj_valid_i[e]),
        .inj_ready_o(inj_ready_o[e]),
        .inj_flit_i (inj_flit_i[e]),
        .ej_valid_o (ej_valid_o[e]),
        .ej_ready_i (ej_ready_i[e]),
        .ej_flit_o  (ej_flit_o[e]),
        .out_fwd_o  (ep_to_net_fwd[e]),
        .out_bwd_i  (net_to_ep_bwd[e]),
        .in_fwd_i   (net_to_ep_fwd[e]),
        .in_bwd_o   (ep_to_net_bwd[e]),
        .hdr_err_o  (ep_hdr_err[e]),
        .pl_err_o   (ep_pl_err[e]),
        .inj_fire_o ()
    );
  end

  initial err_cnt = 0;
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int r = 0; r < NumRouters; r++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (net_hdr_err[r][p].kind != ori_pkg::ErrNone ||
              net_pl_err[r][p].kind != ori_pkg::ErrNone) begin
            err_cnt <= err_cnt + 1;
            if (NoErrors) $error("error event at router %0d port %0d", r, p);
          end
        end
      end
      for (int e = 0; e < NumEp; e++) begin
        if (ep_hdr_err[e].kind != ori_pkg::ErrNone || ep_pl_err[e].kind != ori_pkg::ErrNone) begin
          err_cnt <= err_cnt + 1;
          if (NoErrors) $error("error event at endpoint %0d", e);
        end
      end
    end
  end

endmodule
