// ori_torus_types_pkg: the width-dependent types of the edge-compute torus
// (ori_cfg_pkg::EdgeTorusCfg). The flit and the AXI and APB bundles have the edge fabric's
// widths; the link types carry six one-hot valid bits and six credits (two VCs per class).
// Declared with the typedef macro and passed by ori_noc_torus to ori_noc as type parameters:
//   hdr_t, flit_t, link_fwd_t, link_bwd_t, ni_flit_t  flit and link (`ORI_TYPEDEF_NOC)
// The AXI and APB bundles are those of ori_edge_types_pkg.
// No logic.
`include "ori_typedef.svh"

package ori_torus_types_pkg;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeTorusCfg;

  `ORI_TYPEDEF_NOC(torus, Cfg)

  typedef torus_hdr_t hdr_t;
  typedef torus_flit_t flit_t;
  typedef torus_link_fwd_t link_fwd_t;
  typedef torus_link_bwd_t link_bwd_t;
  typedef torus_ni_flit_t ni_flit_t;

endpackage
