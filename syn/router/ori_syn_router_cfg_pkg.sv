// ori_syn_router_cfg_pkg: configuration of the router synthesis wrapper (ori_syn_router): the
// edge-compute fabric (ori_cfg_pkg::EdgeCfg, XY) with the link layer with retry on or off.
// No logic.
package ori_syn_router_cfg_pkg;

  function automatic ori_pkg::cfg_t edge_cfg(input bit link_retry);
    ori_pkg::cfg_t cfg;
    cfg            = ori_cfg_pkg::EdgeCfg;
    cfg.link_retry = link_retry;
    return cfg;
  endfunction

endpackage
