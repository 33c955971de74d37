// ori_e2e_tb_pkg: classes of the end-to-end bench (dv/tb/e2e): transaction record, scoreboard
// and test. Uses the AXI agents, the SI bench's subordinates and response map
// (ori_si_tb_pkg) and the AXI interface model over DPI (ori_model_axi_dpi_pkg).
// Members of the bench's classes are written in one class and read in another, which the
// per-variable lint reports as undriven or unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package ori_e2e_tb_pkg;

  import ori_axi_agent_pkg::ori_axi_item;
  import ori_axi_agent_pkg::ori_axi_burst;
  import ori_axi_agent_pkg::ori_axi_manager;
  import ori_axi_agent_pkg::ori_axi_lite_manager;
  import ori_axi_agent_pkg::ori_axi_subordinate;
  import ori_axi_agent_pkg::ori_axi_monitor;
  import ori_si_tb_pkg::ori_si_sub;
  import ori_si_tb_pkg::ori_si_lite_sub;
  import ori_si_tb_pkg::ori_si_resp_map;
  import ori_model_axi_dpi_pkg::ori_model_axi_expect;
  import ori_model_axi_dpi_pkg::ExpectSlverr;
  import ori_model_axi_dpi_pkg::ExpectDecerr;

  localparam int unsigned MaxStrbW = ori_axi_agent_pkg::MaxStrbW;
  localparam int unsigned MaxIdW = ori_axi_agent_pkg::MaxIdW;
  localparam int unsigned MaxUserW = ori_axi_agent_pkg::MaxUserW;

  `include "ori_e2e_txn.svh"
  `include "ori_e2e_scoreboard.svh"
  `include "ori_e2e_test.svh"
  `include "ori_e2e_fence_test.svh"

endpackage
