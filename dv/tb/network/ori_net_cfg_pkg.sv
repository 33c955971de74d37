// ori_net_cfg_pkg: configurations of the network bench. Indices 0 to 3 as in the reference
// model (doc/model.rst): 0 edge XY, 1 edge YX, 2 sensor hub (ori_cfg_pkg), 3 the test ring of
// six routers, declared here: up-down routing on the RouteTblRing6 tables, 32-bit flits, 4-flit
// VC buffers and an endpoint at every router. The ring's endpoint kinds only make every
// router carry a local port; the network bench drives NI flit ports, not AXI bridges.
// Indices 0 to 3 have the link layer with retry off (cfg.link_retry = 0): on the edge fabric,
// which ships with it on, these are bench configurations of the VC and credit layer alone.
// Indices 4 and 5 have it on (link document): 4 is the shipped edge XY fabric, 5 the sensor
// hub with it, a bench configuration only; the link layer changes no route and no zero-load
// latency, so model_index gives the reference model the index of the same fabric (0, 2).
// Indices 6 and 7: the edge-compute torus with and without the link layer; the reference model
// runs on its torus configuration 4 (model_index).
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
      axi5: '0,
      ep: ring6_ep(),
      addr_map: '0
  };

  function automatic cfg_t with_retry(input cfg_t base);
    cfg_t cfg;
    cfg            = base;
    cfg.link_retry = 1'b1;
    return cfg;
  endfunction

  function automatic cfg_t without_retry(input cfg_t base);
    cfg_t cfg;
    cfg            = base;
    cfg.link_retry = 1'b0;
    return cfg;
  endfunction

  localparam cfg_t EdgeRetryCfg = with_retry(ori_cfg_pkg::EdgeCfg);
  localparam cfg_t HubRetryCfg = with_retry(ori_cfg_pkg::HubCfg);
  localparam cfg_t EdgeVcLayerCfg = without_retry(ori_cfg_pkg::EdgeCfg);
  localparam cfg_t EdgeYxVcLayerCfg = without_retry(ori_cfg_pkg::EdgeYxCfg);
  localparam cfg_t TorusVcLayerCfg = without_retry(ori_cfg_pkg::EdgeTorusCfg);

  function automatic cfg_t net_cfg(input int unsigned index);
    cfg_t cfg;
    unique case (index)
      0:       cfg = EdgeVcLayerCfg;
      1:       cfg = EdgeYxVcLayerCfg;
      2:       cfg = ori_cfg_pkg::HubCfg;
      4:       cfg = EdgeRetryCfg;
      5:       cfg = HubRetryCfg;
      6:       cfg = ori_cfg_pkg::EdgeTorusCfg;
      7:       cfg = TorusVcLayerCfg;
      default: cfg = Ring6Cfg;
    endcase
    return cfg;
  endfunction

  // Reference-model configuration index of bench configuration index.
  function automatic int unsigned model_index(input int unsigned index);
    unique case (index)
      4:       return 0;
      5:       return 2;
      // The edge-compute torus (4x4, XY) of the reference model.
      6:       return 4;
      7:       return 4;
      default: return index;
    endcase
  endfunction

endpackage
