// ori_lr_cfg_pkg: configurations of the link-with-retry benches: the shipped configurations
// of ori_cfg_pkg (index 0 edge XY, 1 edge YX, 2 sensor hub) with link_retry = 1, as the link
// document's "Configuration" section switches the link layer on.
package ori_lr_cfg_pkg;

  import ori_pkg::*;

  function automatic cfg_t lr_cfg(input int unsigned index);
    cfg_t cfg;
    cfg            = ori_cfg_pkg::cfg_by_index(index);
    cfg.link_retry = 1'b1;
    return cfg;
  endfunction

  // Width of one cumulative credit count (link document, "Configuration"):
  // clog2(max(vc_depth, ni_depth) + 1).
  function automatic int unsigned lr_cred_w(input cfg_t cfg);
    int unsigned d;
    int unsigned w;
    d = (cfg.vc_depth > cfg.ni_depth) ? cfg.vc_depth : cfg.ni_depth;
    w = 0;
    while ((1 << w) < d + 1) w++;
    return w;
  endfunction

endpackage
