// ori_model_dpi_pkg: DPI-C imports of the C++ reference model (dv/model). Tests take every
// expected route, table entry and latency bound from here, never from the design.
// Configuration index: 0 edge XY, 1 edge YX, 2 sensor hub, 3 test ring of six routers.
package ori_model_dpi_pkg;

  import "DPI-C" function int ori_model_num_routers(input int cfg);
  import "DPI-C" function int ori_model_neighbor(
    input int cfg,
    input int router,
    input int port
  );
  // Output port (0..4) of a head flit at router arriving on in_port for dst; -1: route error.
  import "DPI-C" function int ori_model_route(
    input int cfg,
    input int router,
    input int in_port,
    input int dst
  );
  // Routers on the path src..dst, both included.
  import "DPI-C" function int ori_model_path_len(
    input int cfg,
    input int src,
    input int dst
  );
  // Table entry {valid, port[2:0]}; -1 for dimension-order configurations.
  import "DPI-C" function int ori_model_table_entry(
    input int cfg,
    input int router,
    input int dst,
    input int phase
  );
  import "DPI-C" function int ori_model_in_phase(
    input int cfg,
    input int router,
    input int port
  );
  import "DPI-C" function int ori_model_check_tables(input int cfg);
  // Zero-load head-flit latency budget of the requirements: 2 per router plus 4.
  import "DPI-C" function int ori_model_latency_budget(
    input int cfg,
    input int src,
    input int dst
  );
  // Torus dateline step: sub-VC of the output VC of a head at router on in_port with input
  // sub-VC s_in for dst (0 off the torus; -1 route error).
  import "DPI-C" function int ori_model_out_subvc(
    input int cfg,
    input int router,
    input int in_port,
    input int s_in,
    input int dst
  );
  // Sub-VC a packet from src to dst is ejected on; -1 without a path.
  import "DPI-C" function int ori_model_eject_subvc(
    input int cfg,
    input int src,
    input int dst
  );
  // Datelines crossed from src to dst: bit 0 x, bit 1 y; -1 without a path.
  import "DPI-C" function int ori_model_dateline_dims(
    input int cfg,
    input int src,
    input int dst
  );
  // Sub-VCs per class: 2 on the torus, 1 otherwise.
  import "DPI-C" function int ori_model_subvcs(input int cfg);

endpackage
