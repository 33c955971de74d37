// ori_rel_router_pkg: classes of the router error-injection bench (one per file), on the link
// agent (ori_link_agent_pkg), the testbench flit helpers and the reference model over DPI.
/* verilator lint_off UNUSEDSIGNAL */
package ori_rel_router_pkg;

  import ori_tb_flit_pkg::*;
  import ori_link_agent_pkg::*;

  `include "ori_rel_router_sb.svh"
  `include "ori_rel_router_in_cb.svh"
  `include "ori_rel_router_out_cb.svh"
  `include "ori_rel_router_test.svh"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
