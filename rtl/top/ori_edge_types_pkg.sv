// ori_edge_types_pkg: the width-dependent types of the edge-compute fabric
// (ori_cfg_pkg::EdgeCfg; EdgeYxCfg differs only in its routing and has the same widths).
// Declared with the typedef macros and passed by ori_noc_edge to ori_noc as type parameters:
//   hdr_t, flit_t, link_fwd_t, link_bwd_t, ni_flit_t  flit and link (`ORI_TYPEDEF_NOC)
//   axi_aw_chan_t ... axi_r_chan_t, axi_req_t, axi_rsp_t  AXI4 bundles, 32-bit address,
//                                                       64-bit data, 8-bit ID (`ORI_TYPEDEF_AXI)
//   apb_req_t, apb_rsp_t                               APB4 bundles, 32-bit address and data
// No logic.
`include "ori_typedef.svh"
`include "ori_axi_typedef.svh"
`include "ori_apb_typedef.svh"

package ori_edge_types_pkg;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg;
  localparam int unsigned ApbAddrW = 32;
  localparam int unsigned ApbDataW = 32;

  `ORI_TYPEDEF_NOC(edge, Cfg)
  `ORI_TYPEDEF_AXI(axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)
  `ORI_TYPEDEF_APB(apb, ApbAddrW, ApbDataW)

  typedef edge_hdr_t hdr_t;
  typedef edge_flit_t flit_t;
  typedef edge_link_fwd_t link_fwd_t;
  typedef edge_link_bwd_t link_bwd_t;
  typedef edge_ni_flit_t ni_flit_t;

endpackage
