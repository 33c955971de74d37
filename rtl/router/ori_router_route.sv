// ori_router_route: route computation of one router input port for one destination.
// Dimension order (XY, YX; on the torus minimal per dimension, ori_pkg::torus_route): per
// destination the output port from the destination's coordinates (constants of the
// configuration, ori_pkg::coord_x/coord_y) against the router's own (my_x_i, my_y_i: position
// straps); the straps are quasi-static, so the per-destination compares settle once after
// reset and the path from dst_i is one multiplexer of their results. Up-down: the entry table[dst][phase] of the route
// table, with the phase of the input port (phase_i, a strap) selecting the table row beside
// the destination path, and the entry's even parity checked.
// err_o flags a route error: parity error or invalid entry, destination beyond the router
// count, a destination equal to this router without a Local port, or an output port that is
// absent or equal to the input port. port_o is one-hot, or zero with err_o.
// Combinational, no state.
`include "ori_assert.svh"

module ori_router_route #(
    parameter  ori_pkg::cfg_t                          Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  logic           [ori_pkg::NumPorts-1:0] PortEn     = '1,
    parameter  ori_pkg::port_e                         InPort     = ori_pkg::PortLocal,
    localparam int unsigned                            NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned                            NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned                            NodeW      = ori_pkg::node_w(Cfg)
) (
    // Destination of the head flit
    input  logic                  [            NodeW-1:0]      dst_i,
    // Position straps: mesh coordinates of this router, phase label of this input port
    input  logic                  [ori_pkg::MaxNodeW-1:0]      my_x_i,
    input  logic                  [ori_pkg::MaxNodeW-1:0]      my_y_i,
    input  ori_pkg::route_phase_e                              phase_i,
    // Route table contents (up-down), indexed [dst][phase]
    input  ori_pkg::route_entry_t [       NumRouters-1:0][1:0] tbl_entry_i,
    input  logic                  [       NumRouters-1:0][1:0] tbl_par_i,
    // Route
    output logic                  [         NumPorts-1:0]      port_o,
    output logic                                               err_o
);

  localparam int unsigned NumDst = 1 << NodeW;  // every value of dst_i
  // Output ports a head flit of this input may take: present, and not the input port itself.
  localparam logic [NumPorts-1:0] OutAllowed = PortEn & ~(NumPorts'(1) << InPort);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(PortEnFits, $bits(PortEn) == NumPorts)

  localparam int unsigned CoordW = ori_pkg::MaxNodeW;

  if (Cfg.routing == ori_pkg::RouteUpdown) begin : g_updown
    ori_pkg::route_entry_t [NumRouters-1:0] phase_entry;
    logic                  [NumRouters-1:0] phase_par;
    ori_pkg::route_entry_t                  entry;
    logic                                   entry_par;
    logic                                   dst_in_range;
    logic                                   par_err;
    logic                  [  NumPorts-1:0] entry_port;

    // The phase label picks the row of every destination; it is a strap, so this multiplexer
    // is off the path from dst_i.
    always_comb begin : phase_select
      for (int unsigned d = 0; d < NumRouters; d++) begin
        phase_entry[d] = tbl_entry_i[d][phase_i];
        phase_par[d]   = tbl_par_i[d][phase_i];
      end
    end

    assign dst_in_range = (32'(dst_i) < NumRouters);
    // An out-of-range dst_i reads no entry; the route error below covers it.
    assign entry        = dst_in_range ? phase_entry[dst_i] : '0;
    assign entry_par    = dst_in_range ? phase_par[dst_i] : 1'b0;
    assign par_err      = ^{entry_par, entry};

    // Port codes beyond the last port decode to no port.
    always_comb begin : port_decode
      entry_port = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        entry_port[p] = (entry.port == ori_pkg::port_e'(p));
      end
    end

    assign err_o  = !dst_in_range || par_err || !entry.valid || ((entry_port & OutAllowed) == '0);
    assign port_o = err_o ? '0 : entry_port;

    // Coordinates are not read by a table-driven router.
    logic unused_coord;
    assign unused_coord = ^{my_x_i, my_y_i};
  end else begin : g_dor
    // {err, one-hot port} per destination: the destination's coordinates are constants, the
    // router's are straps, so each compare is of a strap against a constant.
    logic [NumDst-1:0][NumPorts:0] dor_route;

    always_comb begin : dor_table
      for (int unsigned d = 0; d < NumDst; d++) begin
        logic [  CoordW-1:0] dst_x;
        logic [  CoordW-1:0] dst_y;
        logic [NumPorts-1:0] out;
        dst_x = CoordW'(ori_pkg::coord_x(Cfg, d));
        dst_y = CoordW'(ori_pkg::coord_y(Cfg, d));
        out   = NumPorts'(1) << ori_pkg::PortLocal;
        if (Cfg.topo == ori_pkg::TopoTorus) begin
          // Compares and sums of the straps with constants of the destination, no divide.
          out = NumPorts'(1) <<
              ori_pkg::torus_route(Cfg, 32'(my_x_i), 32'(my_y_i), 32'(dst_x), 32'(dst_y));
        end else if (Cfg.routing == ori_pkg::RouteYx) begin
          if (dst_y > my_y_i) out = NumPorts'(1) << ori_pkg::PortNorth;
          else if (dst_y < my_y_i) out = NumPorts'(1) << ori_pkg::PortSouth;
          else if (dst_x > my_x_i) out = NumPorts'(1) << ori_pkg::PortEast;
          else if (dst_x < my_x_i) out = NumPorts'(1) << ori_pkg::PortWest;
        end else begin
          if (dst_x > my_x_i) out = NumPorts'(1) << ori_pkg::PortEast;
          else if (dst_x < my_x_i) out = NumPorts'(1) << ori_pkg::PortWest;
          else if (dst_y > my_y_i) out = NumPorts'(1) << ori_pkg::PortNorth;
          else if (dst_y < my_y_i) out = NumPorts'(1) << ori_pkg::PortSouth;
        end
        if ((d >= NumRouters) || ((out & OutAllowed) == '0)) begin
          dor_route[d] = {1'b1, NumPorts'(0)};
        end else begin
          dor_route[d] = {1'b0, out};
        end
      end
    end

    assign {err_o, port_o} = dor_route[dst_i];

    // The table and the phase labels exist only for up-down routing.
    logic unused_tbl;
    assign unused_tbl = ^{tbl_entry_i, tbl_par_i, phase_i};
  end

  // The one-hot route is checked by the input port that owns this instance (it has a clock).

endmodule
