// ori_syn_router: synthesis wrapper of one edge-compute router for its cell count with and
// without the link layer (make synth-router): ori_router of the edge fabric at router RouterId,
// the link layer with retry on (LinkRetry = 1, the shipped setting) or off, its links as flat
// vectors of the configuration's widths. The router's node register port, injection, event,
// counter and clock-gate signals are ports of the wrapper, so synthesis keeps their logic; the
// position straps are tied here to router RouterId's, as constants.
// Latency and handshakes: those of ori_router; no logic of its own.
`include "ori_typedef.svh"

module ori_syn_router #(
    parameter  bit            LinkRetry = 1'b1,
    parameter  int unsigned   RouterId  = 5,
    localparam ori_pkg::cfg_t Cfg       = ori_syn_router_cfg_pkg::edge_cfg(LinkRetry),
    localparam int unsigned   NumPorts  = ori_pkg::NumPorts,
    localparam int unsigned   FwdW      = ori_pkg::link_fwd_w(Cfg),
    localparam int unsigned   BwdW      = ori_pkg::link_bwd_w(Cfg)
) (
    // Clock and reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Links, indexed by ori_pkg::port_e
    input  logic                [NumPorts-1:0][FwdW-1:0] in_fwd_i,
    output logic                [NumPorts-1:0][BwdW-1:0] in_bwd_o,
    output logic                [NumPorts-1:0][FwdW-1:0] out_fwd_o,
    input  logic                [NumPorts-1:0][BwdW-1:0] out_bwd_i,
    // Node registers
    input  ori_pkg::node_req_t                           node_req_i,
    output ori_pkg::node_rsp_t                           node_rsp_o,
    // Error events and injection
    output ori_pkg::err_evt_t   [NumPorts-1:0]           hdr_err_o,
    output ori_pkg::err_evt_t   [NumPorts-1:0]           pl_err_o,
    input  ori_pkg::inj_t       [NumPorts-1:0]           inj_i,
    output logic                [NumPorts-1:0]           inj_fire_o,
    // Clock gating and test controls
    input  logic                                         clkgate_en_i,
    input  logic                                         scan_mode_i,
    input  logic                                         scan_en_i,
    // Counters
    output ori_pkg::port_perf_t [NumPorts-1:0]           perf_o,
    output logic                                         gated_o,
    // Link layer
    output ori_pkg::link_evt_t  [NumPorts-1:0]           link_rx_evt_o,
    output ori_pkg::link_evt_t  [NumPorts-1:0]           link_tx_evt_o,
    output ori_pkg::link_perf_t [NumPorts-1:0]           link_perf_o,
    input  ori_pkg::link_inj_t  [NumPorts-1:0]           link_inj_i,
    output logic                [NumPorts-1:0]           link_inj_fwd_fire_o,
    output logic                [NumPorts-1:0]           link_inj_bwd_fire_o
);

  `ORI_TYPEDEF_NOC(syn, Cfg)

  syn_link_fwd_t [NumPorts-1:0] in_fwd;
  syn_link_bwd_t [NumPorts-1:0] in_bwd;
  syn_link_fwd_t [NumPorts-1:0] out_fwd;
  syn_link_bwd_t [NumPorts-1:0] out_bwd;

  assign in_fwd    = in_fwd_i;
  assign in_bwd_o  = in_bwd;
  assign out_fwd_o = out_fwd;
  assign out_bwd   = out_bwd_i;

  ori_router #(
      .Cfg       (Cfg),
      .PortEn    (ori_pkg::port_en(Cfg, RouterId)),
      .hdr_t     (syn_hdr_t),
      .flit_t    (syn_flit_t),
      .link_fwd_t(syn_link_fwd_t),
      .link_bwd_t(syn_link_bwd_t)
  ) u_router (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .strap_i            (ori_strap_pkg::router_strap(Cfg, RouterId)),
      .in_fwd_i           (in_fwd),
      .in_bwd_o           (in_bwd),
      .out_fwd_o          (out_fwd),
      .out_bwd_i          (out_bwd),
      .node_req_i         (node_req_i),
      .node_rsp_o         (node_rsp_o),
      .hdr_err_o          (hdr_err_o),
      .pl_err_o           (pl_err_o),
      .inj_i              (inj_i),
      .inj_fire_o         (inj_fire_o),
      .clkgate_en_i       (clkgate_en_i),
      .scan_mode_i        (scan_mode_i),
      .scan_en_i          (scan_en_i),
      .perf_o             (perf_o),
      .gated_o            (gated_o),
      .link_rx_evt_o      (link_rx_evt_o),
      .link_tx_evt_o      (link_tx_evt_o),
      .link_perf_o        (link_perf_o),
      .link_inj_i         (link_inj_i),
      .link_inj_fwd_fire_o(link_inj_fwd_fire_o),
      .link_inj_bwd_fire_o(link_inj_bwd_fire_o)
  );

endmodule
