// ori_strap_pkg: the position straps of a router node (ori_pkg::strap_t), computed at
// elaboration from the configuration and the router index. ori_noc, ori_network and the
// benches tie every router node's strap_i from router_strap, so a position is described once.
// The route-table entries come from the generated ori_route_tbl_pkg, which imports ori_pkg:
// that is why the function lives in a package of its own. Constant functions only.
package ori_strap_pkg;

  function automatic ori_pkg::strap_t router_strap(input ori_pkg::cfg_t cfg,
                                                   input int unsigned router);
    ori_pkg::strap_t strap;
    strap       = '0;
    strap.node  = ori_pkg::MaxNodeW'(router);
    strap.chain = ori_pkg::MaxNodeW'(router);
    strap.x     = ori_pkg::MaxNodeW'(ori_pkg::coord_x(cfg, router));
    strap.y     = ori_pkg::MaxNodeW'(ori_pkg::coord_y(cfg, router));
    for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
      strap.phase[p] = ori_route_tbl_pkg::in_phase(cfg.route_tbl, router, ori_pkg::port_e'(p));
    end
    for (int unsigned d = 0; d < ori_pkg::MaxRouters; d++) begin
      for (int unsigned ph = 0; ph < 2; ph++) begin
        strap.tbl[d][ph] = ori_route_tbl_pkg::default_entry(cfg.route_tbl, router, d,
                                                            ori_pkg::route_phase_e'(ph[0]));
      end
    end
    return strap;
  endfunction

endpackage
