// ori_router_route: route computation of one router input port for one destination.
// Dimension order (XY, YX; mesh, and minimal per dimension on the torus, ori_pkg::torus_route):
// the output port of every destination is a constant of the router and the input port,
// computed at elaboration from ori_pkg::coord_x/coord_y; the logic is a decoder of dst_i with
// no arithmetic on signals; the torus's VC step is a constant per output port (input unit).
// Up-down: the entry table[dst][phase] of the route table, with the phase fixed by the input
// port (ori_route_tbl_pkg::in_phase) and the entry's even parity checked.
// err_o flags a route error: parity error or invalid entry, destination beyond the router
// count, a destination equal to this router without a Local port, or an output port that is
// absent or equal to the input port. port_o is one-hot, or zero with err_o.
// Combinational, no state.
`include "ori_assert.svh"

module ori_router_route #(
    parameter  ori_pkg::cfg_t  Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned    RouterId   = 0,
    parameter  ori_pkg::port_e InPort     = ori_pkg::PortLocal,
    localparam int unsigned    NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned    NumRouters = ori_pkg::num_routers(Cfg),
    localparam int unsigned    NodeW      = ori_pkg::node_w(Cfg)
) (
    // Destination of the head flit
    input  logic                  [     NodeW-1:0]      dst_i,
    // Route table contents (up-down), indexed [dst][phase]
    input  ori_pkg::route_entry_t [NumRouters-1:0][1:0] tbl_entry_i,
    input  logic                  [NumRouters-1:0][1:0] tbl_par_i,
    // Route
    output logic                  [  NumPorts-1:0]      port_o,
    output logic                                        err_o
);

  localparam int unsigned NumDst = 1 << NodeW;  // every value of dst_i
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);
  // Output ports a head flit of this input may take: present, and not the input port itself.
  localparam logic [NumPorts-1:0] OutAllowed = PortEn & ~(NumPorts'(1) << InPort);

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(RouterIdInRange, RouterId < NumRouters)

  // {err, one-hot port} per destination.
  typedef logic [NumDst-1:0][NumPorts:0] route_rom_t;

  // Dimension-order route of every destination, evaluated at elaboration.
  function automatic route_rom_t dor_rom();
    route_rom_t     rom;
    int unsigned    my_x;
    int unsigned    my_y;
    int unsigned    dst_x;
    int unsigned    dst_y;
    ori_pkg::port_e out;
    logic           err;
    rom  = '0;
    my_x = ori_pkg::coord_x(Cfg, RouterId);
    my_y = ori_pkg::coord_y(Cfg, RouterId);
    for (int unsigned d = 0; d < NumDst; d++) begin
      dst_x = ori_pkg::coord_x(Cfg, d);
      dst_y = ori_pkg::coord_y(Cfg, d);
      out   = ori_pkg::PortLocal;
      if (Cfg.topo == ori_pkg::TopoTorus) begin
        out = ori_pkg::torus_route(Cfg, my_x, my_y, dst_x, dst_y);
      end else if (Cfg.routing == ori_pkg::RouteYx) begin
        if (dst_y > my_y) out = ori_pkg::PortNorth;
        else if (dst_y < my_y) out = ori_pkg::PortSouth;
        else if (dst_x > my_x) out = ori_pkg::PortEast;
        else if (dst_x < my_x) out = ori_pkg::PortWest;
      end else begin
        if (dst_x > my_x) out = ori_pkg::PortEast;
        else if (dst_x < my_x) out = ori_pkg::PortWest;
        else if (dst_y > my_y) out = ori_pkg::PortNorth;
        else if (dst_y < my_y) out = ori_pkg::PortSouth;
      end
      err = (d >= NumRouters) || !OutAllowed[out];
      if (err) begin
        rom[d] = {1'b1, NumPorts'(0)};
      end else begin
        rom[d] = {1'b0, NumPorts'(1) << out};
      end
    end
    return rom;
  endfunction

  if (Cfg.routing == ori_pkg::RouteUpdown) begin : g_updown
    localparam ori_pkg::route_phase_e Phase = ori_route_tbl_pkg::in_phase(
        Cfg.route_tbl, RouterId, InPort
    );

    ori_pkg::route_entry_t                entry;
    logic                                 entry_par;
    logic                                 dst_in_range;
    logic                                 par_err;
    logic                  [NumPorts-1:0] entry_port;

    assign dst_in_range = (32'(dst_i) < NumRouters);
    // An out-of-range dst_i reads no entry; the route error below covers it.
    assign entry        = dst_in_range ? tbl_entry_i[dst_i][Phase] : '0;
    assign entry_par    = dst_in_range ? tbl_par_i[dst_i][Phase] : 1'b0;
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
  end else begin : g_dor
    localparam route_rom_t Rom = dor_rom();

    assign {err_o, port_o} = Rom[dst_i];

    // The table exists only for up-down routing.
    logic unused_tbl;
    assign unused_tbl = ^{tbl_entry_i, tbl_par_i};
  end

  // The one-hot route is checked by the input port that owns this instance (it has a clock).

endmodule
