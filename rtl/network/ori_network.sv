// ori_network: the routers of a configuration and the links between them, without their
// status nodes (the network bench's and the NI agent's fabric; ori_noc builds its own network
// of router nodes, integration guide, "Partitions"). One ori_router per router, its port set
// ori_pkg::port_en and its straps ori_strap_pkg::router_strap of the router index; every port
// with a neighbour (ori_pkg::neighbor, neighbor_port) is joined to the facing port of that
// neighbour in both directions, the Local port of a router with an
// endpoint to the ep_* arrays (endpoint e at router ori_pkg::ep_router(Cfg, e)), and the inputs
// of absent ports are tied to zero. Mesh, ring and the ring-with-mesh hybrid of
// *TPNoC: An Efficient Topology Reconfigurable NoC Generator*, section 5.
// Latency and handshakes: none of its own. Links are wires between the routers' link
// registers (valid and flit forward, credits backward); per-VC credit flow control as in the
// router specification. Error injection controls pass through per router and output port,
// the clock-gating and scan controls per router, and each router's performance events and
// gated-cycle flag come out per router (router document, "Performance events", "Clock
// gating"). inj_i, clkgate_en_i and the scan inputs default to zero (no injection, every clock
// gate on) where an instance leaves them unconnected. The link layer's events, counters and
// injection (link document) pass through per router and port; link_inj_i defaults to zero.
`include "ori_assert.svh"

module ori_network #(
    parameter  ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  type           hdr_t      = logic,
    parameter  type           flit_t     = logic,
    parameter  type           link_fwd_t = logic,
    parameter  type           link_bwd_t = logic,
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned   NumPorts   = ori_pkg::NumPorts
) (
    input logic clk_i,
    input logic rst_ni,
    // Endpoint links, indexed by endpoint (ori_pkg::ep_router gives its router)
    input link_fwd_t [NumEp-1:0] ep_fwd_i,  // NI to router Local
    output link_bwd_t [NumEp-1:0] ep_bwd_o,
    output link_fwd_t [NumEp-1:0] ep_fwd_o,  // router Local to NI
    input link_bwd_t [NumEp-1:0] ep_bwd_i,
    // Node registers, per router
    input ori_pkg::node_req_t [NumRouters-1:0] node_req_i,
    output ori_pkg::node_rsp_t [NumRouters-1:0] node_rsp_o,
    // Error events, per router and input port
    output ori_pkg::err_evt_t [NumRouters-1:0][NumPorts-1:0] hdr_err_o,
    output ori_pkg::err_evt_t [NumRouters-1:0][NumPorts-1:0] pl_err_o,
    // Error injection, per router and output port
    input ori_pkg::inj_t [NumRouters-1:0][NumPorts-1:0] inj_i = 0,
    output logic [NumRouters-1:0][NumPorts-1:0] inj_fire_o,
    // Clock gating and test controls, per router (CTRL.clkgate_en, scan)
    input logic [NumRouters-1:0] clkgate_en_i = '0,
    input logic [NumRouters-1:0] scan_mode_i = '0,
    input logic [NumRouters-1:0] scan_en_i = '0,
    // Performance events per router and output port, gated-cycle flag per router
    output ori_pkg::port_perf_t [NumRouters-1:0][NumPorts-1:0] perf_o,
    output logic [NumRouters-1:0] gated_o,
    // Link layer per router and port: receiver events (input ports), sender events and
    // counters (output ports), injection and its fire flags
    output ori_pkg::link_evt_t [NumRouters-1:0][NumPorts-1:0] link_rx_evt_o,
    output ori_pkg::link_evt_t [NumRouters-1:0][NumPorts-1:0] link_tx_evt_o,
    output ori_pkg::link_perf_t [NumRouters-1:0][NumPorts-1:0] link_perf_o,
    input ori_pkg::link_inj_t [NumRouters-1:0][NumPorts-1:0] link_inj_i = '0,
    output logic [NumRouters-1:0][NumPorts-1:0] link_inj_fwd_fire_o,
    output logic [NumRouters-1:0][NumPorts-1:0] link_inj_bwd_fire_o
);

  // Endpoint index of a router with an endpoint: the number of endpoints at lower routers.
  function automatic int unsigned ep_index(input int unsigned router);
    int unsigned count;
    count = 0;
    for (int unsigned r = 0; r < router; r++) begin
      if (Cfg.ep[r] != ori_pkg::EpNone) count++;
    end
    return count;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(HasEndpoint, NumEp >= 1)
  `ORI_ASSERT_INIT(HdrTypeWidth, $bits(hdr_t) == ori_pkg::hdr_w(Cfg))
  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::link_fwd_w(Cfg))
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == ori_pkg::link_bwd_w(Cfg))

  // ------------------------------------------------------------------------------------------
  // Router port signals, indexed [router][ori_pkg::port_e]
  // ------------------------------------------------------------------------------------------
  link_fwd_t [NumRouters-1:0][NumPorts-1:0] rtr_in_fwd;
  link_bwd_t [NumRouters-1:0][NumPorts-1:0] rtr_in_bwd;
  link_fwd_t [NumRouters-1:0][NumPorts-1:0] rtr_out_fwd;
  link_bwd_t [NumRouters-1:0][NumPorts-1:0] rtr_out_bwd;

  for (genvar r = 0; r < NumRouters; r++) begin : g_router
    // Local port: the endpoint's links, or tied off where the router has no endpoint.
    if (Cfg.ep[r] != ori_pkg::EpNone) begin : g_local
      localparam int unsigned Ep = ep_index(r);
      `ORI_ASSERT_INIT(EpRouterAgrees, ori_pkg::ep_router(Cfg, Ep) == r)
      assign rtr_in_fwd[r][ori_pkg::PortLocal]  = ep_fwd_i[Ep];
      assign rtr_out_bwd[r][ori_pkg::PortLocal] = ep_bwd_i[Ep];
    end else begin : g_no_local
      assign rtr_in_fwd[r][ori_pkg::PortLocal]  = '0;
      assign rtr_out_bwd[r][ori_pkg::PortLocal] = '0;
      // An absent port's outputs are zero by the router specification.
      logic unused_local;
      assign unused_local = (^rtr_out_fwd[r][ori_pkg::PortLocal]) ^
          (^rtr_in_bwd[r][ori_pkg::PortLocal]);
    end

    // Router ports: joined to the facing port of the neighbour, or tied off.
    for (genvar p = 1; p < NumPorts; p++) begin : g_port
      localparam int Nbr = ori_pkg::neighbor(Cfg, r, ori_pkg::port_e'(p));
      if (Nbr >= 0) begin : g_link
        localparam ori_pkg::port_e Facing = ori_pkg::neighbor_port(Cfg, r, ori_pkg::port_e'(p));
        // The facing port must lead back to this router, or the two links would not pair.
        `ORI_ASSERT_INIT(LinkPairs, ori_pkg::neighbor(Cfg, Nbr, Facing) == int'(r))
        assign rtr_in_fwd[r][p]  = rtr_out_fwd[Nbr][Facing];
        assign rtr_out_bwd[r][p] = rtr_in_bwd[Nbr][Facing];
      end else begin : g_no_link
        assign rtr_in_fwd[r][p]  = '0;
        assign rtr_out_bwd[r][p] = '0;
        logic unused_port;
        assign unused_port = (^rtr_out_fwd[r][p]) ^ (^rtr_in_bwd[r][p]);
      end
    end

    ori_router #(
        .Cfg       (Cfg),
        .PortEn    (ori_pkg::port_en(Cfg, r)),
        .hdr_t     (hdr_t),
        .flit_t    (flit_t),
        .link_fwd_t(link_fwd_t),
        .link_bwd_t(link_bwd_t)
    ) u_router (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .strap_i            (ori_strap_pkg::router_strap(Cfg, r)),
        .in_fwd_i           (rtr_in_fwd[r]),
        .in_bwd_o           (rtr_in_bwd[r]),
        .out_fwd_o          (rtr_out_fwd[r]),
        .out_bwd_i          (rtr_out_bwd[r]),
        .node_req_i         (node_req_i[r]),
        .node_rsp_o         (node_rsp_o[r]),
        .hdr_err_o          (hdr_err_o[r]),
        .pl_err_o           (pl_err_o[r]),
        .inj_i              (inj_i[r]),
        .inj_fire_o         (inj_fire_o[r]),
        .clkgate_en_i       (clkgate_en_i[r]),
        .scan_mode_i        (scan_mode_i[r]),
        .scan_en_i          (scan_en_i[r]),
        .perf_o             (perf_o[r]),
        .gated_o            (gated_o[r]),
        .link_rx_evt_o      (link_rx_evt_o[r]),
        .link_tx_evt_o      (link_tx_evt_o[r]),
        .link_perf_o        (link_perf_o[r]),
        .link_inj_i         (link_inj_i[r]),
        .link_inj_fwd_fire_o(link_inj_fwd_fire_o[r]),
        .link_inj_bwd_fire_o(link_inj_bwd_fire_o[r])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Endpoint outputs: the Local output link and the Local input credits of the endpoint's
  // router.
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumEp; e++) begin : g_ep
    localparam int unsigned Router = ori_pkg::ep_router(Cfg, e);
    assign ep_fwd_o[e] = rtr_out_fwd[Router][ori_pkg::PortLocal];
    assign ep_bwd_o[e] = rtr_in_bwd[Router][ori_pkg::PortLocal];
  end

  // ------------------------------------------------------------------------------------------
  // Assertions: the gated-cycle flag only where the router's gate may switch off.
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NumRouters; r++) begin : g_assert
    `ORI_ASSERT(GatedOnlyEnabled,
                gated_o[r] |-> (clkgate_en_i[r] && !scan_mode_i[r] && !scan_en_i[r]), clk_i, rst_ni)
  end

endmodule
