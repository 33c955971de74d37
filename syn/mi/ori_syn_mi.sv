// ori_syn_mi: synthesis wrapper of one sensor-hub AXI4 MI with its NI flit port, the cut of
// an NI layout partition (architecture, "Physical design"), for its cell count per submodule
// (make synth-mi): ori_ni_mi and ori_ni_flit_port of the hub (ori_cfg_pkg::HubCfg) at router
// NodeId (1 or 2: the AXI4 MIs), AXI4 (Lite = 0) or AXI4-Lite (Lite = 1, router 5), joined
// by their class channels as in ori_noc_ep. Every other port of the two units is a port of
// the wrapper, so synthesis keeps their logic.
// Latency and handshakes: those of ori_ni_mi and ori_ni_flit_port; no logic of its own.
module ori_syn_mi #(
    parameter  int unsigned   NodeId     = 1,
    parameter  bit            Lite       = 1'b0,
    localparam ori_pkg::cfg_t Cfg        = ori_cfg_pkg::HubCfg,
    localparam int unsigned   NumClasses = ori_pkg::NumClasses
) (
    // NoC clock (the NI's gated clock in the fabric) and reset
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // AXI4 subordinate port (NoC clock side of the clock crossing)
    input  ori_hub_types_pkg::axi_req_t                          axi_req_i,
    output ori_hub_types_pkg::axi_rsp_t                          axi_rsp_o,
    // Link to the router's Local input and from its Local output
    output ori_hub_types_pkg::link_fwd_t                         out_fwd_o,
    input  ori_hub_types_pkg::link_bwd_t                         out_bwd_i,
    input  ori_hub_types_pkg::link_fwd_t                         in_fwd_i,
    output ori_hub_types_pkg::link_bwd_t                         in_bwd_o,
    // Node registers (address regions)
    input  ori_pkg::node_req_t                                   node_req_i,
    output ori_pkg::node_rsp_t                                   node_rsp_o,
    // Timeout timebase
    input  logic                                                 timeout_tick_i,
    input  logic                         [ori_pkg::TimeoutW-1:0] timeout_limit_i,
    // Quiesce
    input  logic                                                 quiesce_req_i,
    output logic                                                 quiesce_ack_o,
    // Idle flags, events, counters
    output logic                                                 mi_idle_o,
    output logic                                                 port_idle_o,
    output logic                                                 link_wake_o,
    output ori_pkg::mi_perf_t                                    mi_perf_o,
    output ori_pkg::ni_stat_t                                    stat_o,
    output ori_pkg::ni_evt_t                                     evt_o,
    output ori_pkg::err_evt_t                                    hdr_err_o,
    output ori_pkg::err_evt_t                                    pl_err_o,
    input  ori_pkg::inj_t                                        inj_i,
    output logic                                                 inj_fire_o,
    output ori_pkg::ni_perf_t                                    ni_perf_o,
    // Link layer of the flit port
    output ori_pkg::link_evt_t                                   link_rx_evt_o,
    output ori_pkg::link_evt_t                                   link_tx_evt_o,
    output ori_pkg::link_perf_t                                  link_perf_o,
    input  ori_pkg::link_inj_t                                   link_inj_i,
    output logic                                                 link_inj_fwd_fire_o,
    output logic                                                 link_inj_bwd_fire_o
);

  logic                        [NumClasses-1:0] inj_valid;
  logic                        [NumClasses-1:0] inj_ready;
  ori_hub_types_pkg::ni_flit_t [NumClasses-1:0] inj_flit;
  logic                        [NumClasses-1:0] ej_valid;
  logic                        [NumClasses-1:0] ej_ready;
  ori_hub_types_pkg::ni_flit_t [NumClasses-1:0] ej_flit;

  ori_ni_mi #(
      .Cfg      (Cfg),
      .NodeId   (NodeId),
      .Lite     (Lite),
      .axi_req_t(ori_hub_types_pkg::axi_req_t),
      .axi_rsp_t(ori_hub_types_pkg::axi_rsp_t),
      .ni_flit_t(ori_hub_types_pkg::ni_flit_t)
  ) u_ni_mi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_i      (axi_req_i),
      .axi_rsp_o      (axi_rsp_o),
      .inj_valid_o    (inj_valid),
      .inj_ready_i    (inj_ready),
      .inj_flit_o     (inj_flit),
      .ej_valid_i     (ej_valid),
      .ej_ready_o     (ej_ready),
      .ej_flit_i      (ej_flit),
      .node_req_i     (node_req_i),
      .node_rsp_o     (node_rsp_o),
      .timeout_tick_i (timeout_tick_i),
      .timeout_limit_i(timeout_limit_i),
      .quiesce_req_i  (quiesce_req_i),
      .quiesce_ack_o  (quiesce_ack_o),
      .idle_o         (mi_idle_o),
      .perf_o         (mi_perf_o),
      .stat_o         (stat_o),
      .evt_o          (evt_o)
  );

  ori_ni_flit_port #(
      .Cfg       (Cfg),
      .NodeId    (NodeId),
      .hdr_t     (ori_hub_types_pkg::hdr_t),
      .flit_t    (ori_hub_types_pkg::flit_t),
      .link_fwd_t(ori_hub_types_pkg::link_fwd_t),
      .link_bwd_t(ori_hub_types_pkg::link_bwd_t),
      .ni_flit_t (ori_hub_types_pkg::ni_flit_t)
  ) u_flit_port (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inj_valid_i        (inj_valid),
      .inj_ready_o        (inj_ready),
      .inj_flit_i         (inj_flit),
      .ej_valid_o         (ej_valid),
      .ej_ready_i         (ej_ready),
      .ej_flit_o          (ej_flit),
      .out_fwd_o          (out_fwd_o),
      .out_bwd_i          (out_bwd_i),
      .in_fwd_i           (in_fwd_i),
      .in_bwd_o           (in_bwd_o),
      .hdr_err_o          (hdr_err_o),
      .pl_err_o           (pl_err_o),
      .inj_i              (inj_i),
      .inj_fire_o         (inj_fire_o),
      .perf_o             (ni_perf_o),
      .idle_o             (port_idle_o),
      .link_wake_o        (link_wake_o),
      .link_rx_evt_o      (link_rx_evt_o),
      .link_tx_evt_o      (link_tx_evt_o),
      .link_perf_o        (link_perf_o),
      .link_inj_i         (link_inj_i),
      .link_inj_fwd_fire_o(link_inj_fwd_fire_o),
      .link_inj_bwd_fire_o(link_inj_bwd_fire_o)
  );

endmodule
