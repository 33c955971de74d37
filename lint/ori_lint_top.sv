// ori_lint_top: lint and elaboration top for the shipped configurations, selected by index
// (ori_cfg_pkg::cfg_by_index: 0 edge XY, 1 edge YX, 2 sensor hub, 3 edge-compute torus). It
// instantiates the configuration wrapper an SoC uses, ori_noc_edge (RouteYx = CfgSel == 1),
// ori_noc_hub or ori_noc_torus (the edge fabric's bundles), and
// brings every port out, the bundles as plain vectors of the width of the configuration's
// types, so that lint and Yosys see the whole design with nothing left unconnected.
`include "ori_assert.svh"

module ori_lint_top #(
    parameter int unsigned CfgSel = 0,
    localparam bit IsHub = (CfgSel == 2),
    localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel),
    localparam int unsigned NumEp = ori_pkg::num_ep(Cfg),
    localparam int unsigned NumMi = ori_pkg::num_mi(Cfg),
    localparam int unsigned NumSi = ori_pkg::num_si(Cfg),
    localparam int unsigned AxiReqW = IsHub ? $bits(
        ori_hub_types_pkg::axi_req_t
    ) : $bits(
        ori_edge_types_pkg::axi_req_t
    ),
    localparam int unsigned AxiRspW = IsHub ? $bits(
        ori_hub_types_pkg::axi_rsp_t
    ) : $bits(
        ori_edge_types_pkg::axi_rsp_t
    ),
    localparam int unsigned ApbReqW = IsHub ? $bits(
        ori_hub_types_pkg::apb_req_t
    ) : $bits(
        ori_edge_types_pkg::apb_req_t
    ),
    localparam int unsigned ApbRspW = IsHub ? $bits(
        ori_hub_types_pkg::apb_rsp_t
    ) : $bits(
        ori_edge_types_pkg::apb_rsp_t
    )
) (
    // NoC clock and reset
    input  logic                            clk_noc_i,
    input  logic                            rst_noc_ni,
    // Configuration clock, reset and APB4 subordinate port
    input  logic                            clk_cfg_i,
    input  logic                            rst_cfg_ni,
    input  logic [ApbReqW-1:0]              apb_req_i,
    output logic [ApbRspW-1:0]              apb_rsp_o,
    // Endpoint clocks and resets
    input  logic [  NumEp-1:0]              clk_ep_i,
    input  logic [  NumEp-1:0]              rst_ep_ni,
    // Manager interfaces
    input  logic [  NumMi-1:0][AxiReqW-1:0] mi_req_i,
    output logic [  NumMi-1:0][AxiRspW-1:0] mi_rsp_o,
    // Subordinate interfaces
    output logic [  NumSi-1:0][AxiReqW-1:0] si_req_o,
    input  logic [  NumSi-1:0][AxiRspW-1:0] si_rsp_i,
    // Quiesce request and acknowledge per endpoint (endpoint clocks)
    input  logic [  NumEp-1:0]              qreq_i,
    output logic [  NumEp-1:0]              qack_o,
    // Level interrupts
    output logic                            irq_error_o,
    output logic                            irq_timeout_o,
    // Test
    input  logic                            scan_mode_i,
    input  logic                            scan_en_i
);

  `ORI_ASSERT_INIT(CfgSelInRange, CfgSel <= 3)

  if (IsHub) begin : g_hub
    ori_noc_hub u_noc (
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
  end else if (CfgSel == 3) begin : g_torus
    ori_noc_torus u_noc (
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
  end else begin : g_edge
    ori_noc_edge #(
        .RouteYx(CfgSel == 1)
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
  end

endmodule
