// ori_tb_cfg_pkg: configurations of the unit benches whose link agents speak the VC and credit
// layer of the flit document, section "Link" (one-hot valid forward, one credit pulse per VC
// backward): the router, error-injection router and NI flit port benches. vc_layer_cfg(index)
// is ori_cfg_pkg::cfg_by_index(index) with the link layer with retry off (cfg.link_retry = 0),
// so these benches test that layer's hardware, which the sensor hub ships, on every fabric;
// the link layer itself, which the edge-compute fabric ships, is tested by the link-pair,
// link-router, network and top-level benches (link document).
package ori_tb_cfg_pkg;

  function automatic ori_pkg::cfg_t vc_layer_cfg(input int unsigned index);
    ori_pkg::cfg_t cfg;
    cfg            = ori_cfg_pkg::cfg_by_index(index);
    cfg.link_retry = 1'b0;
    return cfg;
  endfunction

endpackage
