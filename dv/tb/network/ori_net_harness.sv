// ori_net_harness: the network harness shared by the network and network error-injection
// benches. ori_network of configuration CfgSel (ori_net_cfg_pkg::net_cfg; the reference
// model's index) with one ori_ni_flit_port at every endpoint, each behind an ori_ni_if (ni_bus,
// for the NI-side agent) and its adapter. The endpoint links are copied into the bench's
// ori_net_mon_if (mon) for the credit balance check: without the link layer the credit bits,
// with it (Cfg.link_retry) the increase of each VC's cumulative count in the backward word over
// the previous cycle's word (link document, "Cumulative credits"; the bench is fault-free, so
// every backward word is good, and a link event is reported by the bench as an error; words
// that carry a replayed flit are not counted as sent). Node
// register ports are idle. Error injection, error events, clock-gate enables and performance
// events of the routers (indexed by router) and of the NI flit ports (indexed by endpoint), and
// the link-layer events and counter events of both, are ports of the harness.
`include "ori_typedef.svh"

module ori_net_harness #(
    parameter  int unsigned   CfgSel     = 0,
    localparam ori_pkg::cfg_t Cfg        = ori_net_cfg_pkg::net_cfg(CfgSel),
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned   NumPorts   = ori_pkg::NumPorts
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Endpoint links, copied for the credit balance
           ori_net_mon_if                                      mon,
    // Routers: error injection, error events, clock gating, performance events
    input  ori_pkg::inj_t       [NumRouters-1:0][NumPorts-1:0] net_inj_i,
    output logic                [NumRouters-1:0][NumPorts-1:0] net_fire_o,
    output ori_pkg::err_evt_t   [NumRouters-1:0][NumPorts-1:0] net_hdr_err_o,
    output ori_pkg::err_evt_t   [NumRouters-1:0][NumPorts-1:0] net_pl_err_o,
    input  logic                [NumRouters-1:0]               clkgate_en_i,
    output logic                [NumRouters-1:0]               gated_o,
    output ori_pkg::port_perf_t [NumRouters-1:0][NumPorts-1:0] net_perf_o,
    // NI flit ports, by endpoint: error injection, error events, performance events
    input  ori_pkg::inj_t       [     NumEp-1:0]               ni_inj_i,
    output logic                [     NumEp-1:0]               ni_fire_o,
    output ori_pkg::err_evt_t   [     NumEp-1:0]               ni_hdr_err_o,
    output ori_pkg::err_evt_t   [     NumEp-1:0]               ni_pl_err_o,
    output ori_pkg::ni_perf_t   [     NumEp-1:0]               ni_perf_o,
    // Link layer: receiver events, sender events and counter events (zero without it)
    output ori_pkg::link_evt_t  [NumRouters-1:0][NumPorts-1:0] net_link_rx_evt_o,
    output ori_pkg::link_evt_t  [NumRouters-1:0][NumPorts-1:0] net_link_tx_evt_o,
    output ori_pkg::link_perf_t [NumRouters-1:0][NumPorts-1:0] net_link_perf_o,
    output ori_pkg::link_evt_t  [     NumEp-1:0]               ni_link_rx_evt_o,
    output ori_pkg::link_evt_t  [     NumEp-1:0]               ni_link_tx_evt_o,
    output ori_pkg::link_perf_t [     NumEp-1:0]               ni_link_perf_o
);
  import ori_pkg::*;

  localparam int unsigned NodeW = node_w(Cfg);
  localparam int unsigned NumVc = num_vc(Cfg);
  localparam int unsigned CredW = link_cred_w(Cfg);
  localparam int unsigned CntW = $bits(mon.inj_credit[0][0]);

  `ORI_TYPEDEF_NOC(ori, Cfg)

  ori_link_fwd_t [     NumEp-1:0] ni_to_net_fwd;
  ori_link_bwd_t [     NumEp-1:0] net_to_ni_bwd;
  ori_link_fwd_t [     NumEp-1:0] net_to_ni_fwd;
  ori_link_bwd_t [     NumEp-1:0] ni_to_net_bwd;
  node_req_t     [NumRouters-1:0] node_req;
  node_rsp_t     [NumRouters-1:0] node_rsp;

  assign node_req = '0;

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t)
  ) u_network (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ep_fwd_i           (ni_to_net_fwd),
      .ep_bwd_o           (net_to_ni_bwd),
      .ep_fwd_o           (net_to_ni_fwd),
      .ep_bwd_i           (ni_to_net_bwd),
      .node_req_i         (node_req),
      .node_rsp_o         (node_rsp),
      .hdr_err_o          (net_hdr_err_o),
      .pl_err_o           (net_pl_err_o),
      .inj_i              (net_inj_i),
      .inj_fire_o         (net_fire_o),
      .clkgate_en_i       (clkgate_en_i),
      .scan_mode_i        ('0),
      .scan_en_i          ('0),
      .perf_o             (net_perf_o),
      .gated_o            (gated_o),
      .link_rx_evt_o      (net_link_rx_evt_o),
      .link_tx_evt_o      (net_link_tx_evt_o),
      .link_perf_o        (net_link_perf_o),
      .link_inj_i         ('0),
      .link_inj_fwd_fire_o(),
      .link_inj_bwd_fire_o()
  );

  virtual ori_ni_if ni_bus[NumEp];

  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    logic         [NumClasses-1:0] inj_valid;
    logic         [NumClasses-1:0] inj_ready;
    ori_ni_flit_t [NumClasses-1:0] inj_flit;
    logic         [NumClasses-1:0] ej_valid;
    logic         [NumClasses-1:0] ej_ready;
    ori_ni_flit_t [NumClasses-1:0] ej_flit;
    logic                          ni_idle;

    ori_ni_if u_bus (
        .clk_i (clk_i),
        .rst_ni(rst_ni)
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
        .hdr_t     (ori_hdr_t),
        .flit_t    (ori_flit_t),
        .link_fwd_t(ori_link_fwd_t),
        .link_bwd_t(ori_link_bwd_t),
        .ni_flit_t (ori_ni_flit_t)
    ) u_flit_port (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .node_i             (ori_strap_pkg::router_strap(Cfg, ep_router(Cfg, e)).node),
        .inj_valid_i        (inj_valid),
        .inj_ready_o        (inj_ready),
        .inj_flit_i         (inj_flit),
        .ej_valid_o         (ej_valid),
        .ej_ready_i         (ej_ready),
        .ej_flit_o          (ej_flit),
        .out_fwd_o          (ni_to_net_fwd[e]),
        .out_bwd_i          (net_to_ni_bwd[e]),
        .in_fwd_i           (net_to_ni_fwd[e]),
        .in_bwd_o           (ni_to_net_bwd[e]),
        .hdr_err_o          (ni_hdr_err_o[e]),
        .pl_err_o           (ni_pl_err_o[e]),
        .inj_i              (ni_inj_i[e]),
        .inj_fire_o         (ni_fire_o[e]),
        .perf_o             (ni_perf_o[e]),
        .idle_o             (ni_idle),
        .link_rx_evt_o      (ni_link_rx_evt_o[e]),
        .link_tx_evt_o      (ni_link_tx_evt_o[e]),
        .link_perf_o        (ni_link_perf_o[e]),
        .link_inj_i         ('0),
        .link_inj_fwd_fire_o(),
        .link_inj_bwd_fire_o()
    );

    initial ni_bus[e] = u_bus;

    // A flit sent again from the replay buffer (link_perf_t.replay, in the cycle the link
    // register holds it) took its credit at its first sending: only first sendings count.
    localparam int unsigned MonVc = $bits(mon.inj_valid[0]);

    assign mon.inj_valid[e] = MonVc'(ni_to_net_fwd[e].valid & {NumVc{~ni_link_perf_o[e].replay}});
    assign mon.ej_valid[e] = MonVc'(net_to_ni_fwd[e].valid & {NumVc{~net_link_perf_o[ep_router(
        Cfg, e
    )][PortLocal].replay}});
    for (genvar v = NumVc; v < int'(MonVc); v++) begin : gen_mon_unused_vc
      assign mon.inj_credit[e][v] = '0;
      assign mon.ej_credit[e][v]  = '0;
    end

    if (Cfg.link_retry) begin : gen_cum
      // Cumulative count of VC v: bits [CredW*v +: CredW] of the backward codeword (link
      // document, "Link words"). The previous word's counts restart at zero with the
      // receivers' backward registers.
      logic [NumVc-1:0][CredW-1:0] inj_cum_q;
      logic [NumVc-1:0][CredW-1:0] ej_cum_q;
      logic [NumVc-1:0][CredW-1:0] inj_cum;
      logic [NumVc-1:0][CredW-1:0] ej_cum;

      assign inj_cum = net_to_ni_bwd[e].lnk[NumVc*CredW-1:0];
      assign ej_cum  = ni_to_net_bwd[e].lnk[NumVc*CredW-1:0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inj_cum_q <= '0;
          ej_cum_q  <= '0;
        end else begin
          inj_cum_q <= inj_cum;
          ej_cum_q  <= ej_cum;
        end
      end

      for (genvar v = 0; v < int'(NumVc); v++) begin : gen_vc
        logic [CredW-1:0] inj_inc;
        logic [CredW-1:0] ej_inc;
        assign inj_inc              = inj_cum[v] - inj_cum_q[v];
        assign ej_inc               = ej_cum[v] - ej_cum_q[v];
        assign mon.inj_credit[e][v] = CntW'(inj_inc);
        assign mon.ej_credit[e][v]  = CntW'(ej_inc);
      end
    end else begin : gen_bits
      for (genvar v = 0; v < int'(NumVc); v++) begin : gen_vc
        assign mon.inj_credit[e][v] = CntW'(net_to_ni_bwd[e].credit[v]);
        assign mon.ej_credit[e][v]  = CntW'(ni_to_net_bwd[e].credit[v]);
      end
    end
  end

  for (genvar e = NumEp; e < int'(MaxRouters); e++) begin : gen_no_ep
    assign mon.inj_valid[e]  = '0;
    assign mon.inj_credit[e] = '0;
    assign mon.ej_valid[e]   = '0;
    assign mon.ej_credit[e]  = '0;
  end

endmodule
