// ori_cfg_pkg: the shipped configurations of Oriole-NoC.
//   EdgeCfg / EdgeYxCfg: edge-compute fabric, 4x4 mesh, XY or YX dimension-order routing,
//     64-bit flits and AXI data, MIs at routers 0-7, SIs at routers 8-15 (12 and 13 AXI4-Lite),
//     the link layer with retry on every link (link document), the AXI5 poison and data check
//     on every AXI4 interface.
//   HubCfg: sensor-hub fabric, ring 0-1-2-3 bridged (ring 0 SOUTH to router 4 WEST) to a 2x2
//     mesh 4-7, table-driven up-down routing, 32-bit flits and AXI data, 4-flit VC buffers,
//     MIs at routers 1, 2 (AXI4) and 5 (AXI4-Lite), SIs at 3 (AXI4-Lite), 6 and 7 (AXI4),
//     without the link layer (its area is kept for the layout gate, integration guide) and
//     without the AXI5 extensions.
//   EdgeTorusCfg: edge-compute torus, 4x4 torus with wraparound links, XY dimension order with
//     dateline VCs (two VCs per class of four flits), the edge fabric's endpoints, widths, NI
//     depth, link layer and AXI5 extensions (network document, "ori_network").
// No logic.
package ori_cfg_pkg;

  import ori_pkg::*;

  // Region i of the edge fabric maps 256 MiB at i * 256 MiB (pages i * 0x10000 to
  // i * 0x10000 + 0xFFFF) to the SI at router 8 + i; the upper half of the 32-bit space is
  // unmapped at reset and answers DECERR. Base and limit are 4 KiB page numbers.
  function automatic addr_region_t [NumAddrRegions-1:0] edge_addr_map();
    addr_region_t [NumAddrRegions-1:0] map;
    map = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      map[i].base   = CfgAddrW'(i) << 16;
      map[i].limit  = (CfgAddrW'(i) << 16) | CfgAddrW'(20'h0_FFFF);
      map[i].dest   = MaxNodeW'(8 + i);
      map[i].enable = 1'b1;
    end
    return map;
  endfunction

  function automatic ep_e [MaxRouters-1:0] edge_ep();
    ep_e [MaxRouters-1:0] ep;
    for (int unsigned r = 0; r < MaxRouters; r++) begin
      if (r < 8) ep[r] = EpMiAxi4;
      else if (r == 12 || r == 13) ep[r] = EpSiAxiLite;
      else if (r < 16) ep[r] = EpSiAxi4;
      else ep[r] = EpNone;
    end
    return ep;
  endfunction

  // AXI5 poison and data check on every AXI4 interface of the edge fabric (architecture, "AXI5
  // poison and data check"); the AXI4-Lite SIs at routers 12 and 13 stay without.
  function automatic logic [MaxRouters-1:0] edge_axi5();
    ep_e  [MaxRouters-1:0] ep;
    logic [MaxRouters-1:0] axi5;
    ep = edge_ep();
    for (int unsigned r = 0; r < MaxRouters; r++) begin
      axi5[r] = (ep[r] == EpMiAxi4) || (ep[r] == EpSiAxi4);
    end
    return axi5;
  endfunction

  localparam cfg_t EdgeCfg = '{
      topo: TopoMesh,
      routing: RouteXy,
      route_tbl: RouteTblNone,
      mesh_x: 4,
      mesh_y: 4,
      ring_size: 0,
      flit_data_w: 64,
      axi_addr_w: 32,
      axi_data_w: 64,
      axi_id_w: 8,
      axi_user_w: 1,
      vc_per_class: 1,
      vc_depth: 6,
      ni_depth: 6,
      mi_outstanding: 16,
      si_outstanding: 16,
      cdc_depth: 8,
      mi_rbuf_beats: 128,
      link_retry: 1'b1,
      axi5: edge_axi5(),
      ep: edge_ep(),
      addr_map: edge_addr_map()
  };

  localparam cfg_t EdgeYxCfg = '{
      topo: TopoMesh,
      routing: RouteYx,
      route_tbl: RouteTblNone,
      mesh_x: 4,
      mesh_y: 4,
      ring_size: 0,
      flit_data_w: 64,
      axi_addr_w: 32,
      axi_data_w: 64,
      axi_id_w: 8,
      axi_user_w: 1,
      vc_per_class: 1,
      vc_depth: 6,
      ni_depth: 6,
      mi_outstanding: 16,
      si_outstanding: 16,
      cdc_depth: 8,
      mi_rbuf_beats: 128,
      link_retry: 1'b1,
      axi5: edge_axi5(),
      ep: edge_ep(),
      addr_map: edge_addr_map()
  };

  // Sensor hub: regions 0-2 map 256 MiB each (the first three blocks of 0x10000 pages of
  // 4 KiB) to the SIs at routers 6, 7 and 3. Base and limit are page numbers.
  function automatic addr_region_t [NumAddrRegions-1:0] hub_addr_map();
    addr_region_t [NumAddrRegions-1:0] map;
    map    = '0;
    map[0] = '{base: 64'h0_0000, limit: 64'h0_FFFF, dest: 5'd6, enable: 1'b1};
    map[1] = '{base: 64'h1_0000, limit: 64'h1_FFFF, dest: 5'd7, enable: 1'b1};
    map[2] = '{base: 64'h2_0000, limit: 64'h2_FFFF, dest: 5'd3, enable: 1'b1};
    return map;
  endfunction

  function automatic ep_e [MaxRouters-1:0] hub_ep();
    ep_e [MaxRouters-1:0] ep;
    for (int unsigned r = 0; r < MaxRouters; r++) ep[r] = EpNone;
    ep[1] = EpMiAxi4;
    ep[2] = EpMiAxi4;
    ep[3] = EpSiAxiLite;
    ep[5] = EpMiAxiLite;
    ep[6] = EpSiAxi4;
    ep[7] = EpSiAxi4;
    return ep;
  endfunction

  localparam cfg_t HubCfg = '{
      topo: TopoHybrid,
      routing: RouteUpdown,
      route_tbl: RouteTblHub,
      mesh_x: 2,
      mesh_y: 2,
      ring_size: 4,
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
      ep: hub_ep(),
      addr_map: hub_addr_map()
  };

  localparam cfg_t EdgeTorusCfg = '{
      topo: TopoTorus,
      routing: RouteXy,
      route_tbl: RouteTblNone,
      mesh_x: 4,
      mesh_y: 4,
      ring_size: 0,
      flit_data_w: 64,
      axi_addr_w: 32,
      axi_data_w: 64,
      axi_id_w: 8,
      axi_user_w: 1,
      vc_per_class: 2,
      vc_depth: 4,
      ni_depth: 6,
      mi_outstanding: 16,
      si_outstanding: 16,
      cdc_depth: 8,
      mi_rbuf_beats: 128,
      link_retry: 1'b1,
      axi5: edge_axi5(),
      ep: edge_ep(),
      addr_map: edge_addr_map()
  };

  // Selection by index, for wrappers that take an integer parameter (lint and elaboration
  // tops): 0 edge XY, 1 edge YX, 2 sensor hub, 3 edge-compute torus.
  function automatic cfg_t cfg_by_index(input int unsigned index);
    cfg_t cfg;
    unique case (index)
      0:       cfg = EdgeCfg;
      1:       cfg = EdgeYxCfg;
      3:       cfg = EdgeTorusCfg;
      default: cfg = HubCfg;
    endcase
    return cfg;
  endfunction

endpackage
