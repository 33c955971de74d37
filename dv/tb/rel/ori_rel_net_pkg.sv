// ori_rel_net_pkg: classes of the network error-injection bench (one per file), on the
// NI-side agent (ori_ni_agent_pkg), the testbench flit helpers and the reference model.
package ori_rel_net_pkg;

  import ori_tb_flit_pkg::*;
  import ori_ni_agent_pkg::*;

  `include "ori_rel_net_evt.svh"
  `include "ori_rel_net_test.svh"

endpackage
