// ori_router_tb_pkg: classes of the router bench (one per file).
// The bench classes pass ports, VCs and syndromes as int and keep whole configuration
// structs; each use reads only the bits it needs.
/* verilator lint_off UNUSEDSIGNAL */
package ori_router_tb_pkg;

  import ori_tb_flit_pkg::*;
  import ori_link_agent_pkg::*;

  `include "ori_router_sb.sv"
  `include "ori_router_in_cb.sv"
  `include "ori_router_out_cb.sv"
  `include "ori_router_env.sv"
  `include "ori_router_random_test.sv"
  `include "ori_router_errors_test.sv"
  `include "ori_router_wire_log.sv"
  `include "ori_router_perf_test.sv"
  `include "ori_router_gating_test.sv"
  `include "ori_router_gating_stall_test.sv"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
