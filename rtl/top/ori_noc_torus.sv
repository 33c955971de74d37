// ori_noc_torus: the edge-compute torus, the module an SoC instantiates for it (integration
// guide, "Top level"). ori_noc with ori_cfg_pkg::EdgeTorusCfg and the types of
// ori_torus_types_pkg: a 4x4 torus with wraparound links and dateline VCs (two VCs per class),
// the edge fabric's 16 endpoints (MIs at routers 0-7, SIs at 8-15, 12 and 13 AXI4-Lite), AXI4
// 64-bit data, 32-bit address, 8-bit ID; the AXI and APB bundles are the edge fabric's.
// Latency and handshakes: those of ori_noc; no logic of its own.
`include "ori_assert.svh"

module ori_noc_torus #(
    localparam ori_pkg::cfg_t Cfg   = ori_cfg_pkg::EdgeTorusCfg,
    localparam int unsigned   NumEp = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumMi = ori_pkg::num_mi(Cfg),
    localparam int unsigned   NumSi = ori_pkg::num_si(Cfg)
) (
    // NoC clock and reset
    input  logic                                     clk_noc_i,
    input  logic                                     rst_noc_ni,
    // Configuration clock, reset and APB4 subordinate port
    input  logic                                     clk_cfg_i,
    input  logic                                     rst_cfg_ni,
    input  ori_edge_types_pkg::apb_req_t             apb_req_i,
    output ori_edge_types_pkg::apb_rsp_t             apb_rsp_o,
    // Endpoint clocks and resets, indexed by endpoint (ascending router order)
    input  logic                         [NumEp-1:0] clk_ep_i,
    input  logic                         [NumEp-1:0] rst_ep_ni,
    // Manager interfaces: AXI4 subordinate ports, indexed by MI (ascending router order)
    input  ori_edge_types_pkg::axi_req_t [NumMi-1:0] mi_req_i,
    output ori_edge_types_pkg::axi_rsp_t [NumMi-1:0] mi_rsp_o,
    // Subordinate interfaces: AXI4 manager ports, indexed by SI (ascending router order)
    output ori_edge_types_pkg::axi_req_t [NumSi-1:0] si_req_o,
    input  ori_edge_types_pkg::axi_rsp_t [NumSi-1:0] si_rsp_i,
    // Quiesce request and acknowledge per endpoint (endpoint clocks)
    input  logic                         [NumEp-1:0] qreq_i,
    output logic                         [NumEp-1:0] qack_o,
    // Level interrupts
    output logic                                     irq_error_o,
    output logic                                     irq_timeout_o,
    // Test
    input  logic                                     scan_mode_i,
    input  logic                                     scan_en_i
);

  // The AXI and APB bundles are the edge fabric's; the flit and link types the torus's own.
  `ORI_ASSERT_INIT(TypesMatchCfg, ori_pkg::link_fwd_w(Cfg) == $bits(ori_torus_types_pkg::link_fwd_t)
                   && (Cfg.axi_data_w == ori_edge_types_pkg::Cfg.axi_data_w))

  ori_noc #(
      .Cfg       (Cfg),
      .hdr_t     (ori_torus_types_pkg::hdr_t),
      .flit_t    (ori_torus_types_pkg::flit_t),
      .link_fwd_t(ori_torus_types_pkg::link_fwd_t),
      .link_bwd_t(ori_torus_types_pkg::link_bwd_t),
      .ni_flit_t (ori_torus_types_pkg::ni_flit_t),
      .axi_req_t (ori_edge_types_pkg::axi_req_t),
      .axi_rsp_t (ori_edge_types_pkg::axi_rsp_t),
      .apb_req_t (ori_edge_types_pkg::apb_req_t),
      .apb_rsp_t (ori_edge_types_pkg::apb_rsp_t)
  ) u_noc (
      .clk_noc_i    (clk_noc_i),
      .rst_noc_ni   (rst_noc_ni),
      .clk_cfg_i    (clk_cfg_i),
      .rst_cfg_ni   (rst_cfg_ni),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .clk_ep_i     (clk_ep_i),
      .rst_ep_ni    (rst_ep_ni),
      .mi_req_i     (mi_req_i),
      .mi_rsp_o     (mi_rsp_o),
      .si_req_o     (si_req_o),
      .si_rsp_i     (si_rsp_i),
      .irq_error_o  (irq_error_o),
      .irq_timeout_o(irq_timeout_o),
      .qreq_i       (qreq_i),
      .qack_o       (qack_o),
      .scan_mode_i  (scan_mode_i),
      .scan_en_i    (scan_en_i)
  );

endmodule
