// ori_net_tb_pkg: classes of the network bench (dv/tb/network): the environment, its
// scoreboard and the tests (traffic, saturate, perf, gating, dateline), on the NI-side agent
// (ori_ni_agent_pkg) and the reference model over DPI (ori_model_dpi_pkg).
package ori_net_tb_pkg;

  import ori_ni_agent_pkg::*;

  `include "ori_net_scoreboard.svh"
  `include "ori_net_env.svh"
  `include "ori_net_traffic_test.svh"
  `include "ori_net_saturate_test.svh"
  `include "ori_net_perf_test.svh"
  `include "ori_net_gating_test.svh"
  `include "ori_net_dateline_test.svh"

endpackage
