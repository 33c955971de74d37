// ori_net_cfg_pkg: configurations of the network bench. Index as in the reference model
// (doc/model.rst): 0 edge XY, 1 edge YX, 2 sensor hub (ori_cfg_pkg), 3 the test ring of six
// routers, declared here: up-down routing on the RouteTblRing6 tables, 32-bit flits, 4-flit
// VC buffers and an endpoint at every router. The ring's endpoint kinds only make every
// router carry a local port; the network bench drives NI flit ports, not AXI bridges.
package ori_net_cfg_pkg;

  import ori_pkg::*;

  function automatic ep_e [MaxRouters-1:0] ring6_ep();
    ep_e [MaxRouters-1:0] ep;
    for (int unsigned r = 0; r < MaxRouters; r++) begin
      if (r < 6) ep[r] = (r < 3) ? EpMiAxi4 : EpSiAxi4;
      else ep[r] = EpNone;
    end
    return ep;
  endfunction

  localparam cfg_t Ring6Cfg = '{
      topo: TopoRing,
      routing: RouteUpdown,
      route_tbl: RouteTblRing6,
      mesh_x: 0,
      mesh_y: 0,
      ring_size: 6,
      flit_data_w: 32,
      axi_addr_w: 32,
      axi_data_w: 32,
      axi_id_w: 8,
      axi_user_w: 1,
      vc_per_class: 1,
      vc_depth: 4,
      ni_depth: 4,
      mi_outstanding: 16,
      si_outstanding: 16,
      cdc_depth: 8,
      mi_rbuf_beats: 32,
      link_retry: 1'b0,
      ep: ring6_ep(),
      addr_map: '0
  };

  function automatic cfg_t net_cfg(input int unsigned index);
    cfg_t cfg;
    unique case (index)
      0:       cfg = ori_cfg_pkg::EdgeCfg;
      1:       cfg = ori_cfg_pkg::EdgeYxCfg;
      2:       cfg = ori_cfg_pkg::HubCfg;
      default: cfg = Ring6Cfg;
    endcase
    return cfg;
  endfunction

endpackage
