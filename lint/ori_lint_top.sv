// ori_lint_top: lint and elaboration top for the shipped configurations, selected by index
// (ori_cfg_pkg::cfg_by_index: 0 edge XY, 1 edge YX, 2 sensor hub). It declares the
// configuration's types, instantiates the network and brings every port out as a plain
// vector, so that lint and Yosys see the whole design with nothing left unconnected.
`include "ori_typedef.svh"

module ori_lint_top #(
    parameter  int unsigned   CfgSel     = 0,
    localparam ori_pkg::cfg_t Cfg        = ori_cfg_pkg::cfg_by_index(CfgSel),
    localparam int unsigned   NumEp      = ori_pkg::num_ep(Cfg),
    localparam int unsigned   NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned   LinkFwdW   = ori_pkg::flit_w(Cfg) + ori_pkg::num_vc(Cfg),
    localparam int unsigned   LinkBwdW   = ori_pkg::num_vc(Cfg)
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Endpoint links as plain vectors
    input  logic               [     NumEp-1:0][         LinkFwdW-1:0] ep_fwd_i,
    output logic               [     NumEp-1:0][         LinkBwdW-1:0] ep_bwd_o,
    output logic               [     NumEp-1:0][         LinkFwdW-1:0] ep_fwd_o,
    input  logic               [     NumEp-1:0][         LinkBwdW-1:0] ep_bwd_i,
    // Node registers and error events
    input  ori_pkg::node_req_t [NumRouters-1:0]                        node_req_i,
    output ori_pkg::node_rsp_t [NumRouters-1:0]                        node_rsp_o,
    output ori_pkg::err_evt_t  [NumRouters-1:0][ori_pkg::NumPorts-1:0] hdr_err_o,
    output ori_pkg::err_evt_t  [NumRouters-1:0][ori_pkg::NumPorts-1:0] pl_err_o
);

  `ORI_TYPEDEF_NOC(ori, Cfg)

  ori_link_fwd_t [NumEp-1:0] ep_fwd_in;
  ori_link_bwd_t [NumEp-1:0] ep_bwd_out;
  ori_link_fwd_t [NumEp-1:0] ep_fwd_out;
  ori_link_bwd_t [NumEp-1:0] ep_bwd_in;

  assign ep_fwd_in = ep_fwd_i;
  assign ep_bwd_in = ep_bwd_i;
  assign ep_bwd_o  = ep_bwd_out;
  assign ep_fwd_o  = ep_fwd_out;

  ori_network #(
      .Cfg       (Cfg),
      .hdr_t     (ori_hdr_t),
      .flit_t    (ori_flit_t),
      .link_fwd_t(ori_link_fwd_t),
      .link_bwd_t(ori_link_bwd_t)
  ) u_network (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ep_fwd_i  (ep_fwd_in),
      .ep_bwd_o  (ep_bwd_out),
      .ep_fwd_o  (ep_fwd_out),
      .ep_bwd_i  (ep_bwd_in),
      .node_req_i(node_req_i),
      .node_rsp_o(node_rsp_o),
      .hdr_err_o (hdr_err_o),
      .pl_err_o  (pl_err_o)
  );

endmodule
