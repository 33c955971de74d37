// ori_lrr_tb_pkg: classes of the router link-retry bench (one per file). Reuses the link-pair
// bench's source and sink (ori_lr_tb_pkg) and the router bench's scoreboard
// (ori_router_tb_pkg).
/* verilator lint_off UNUSEDSIGNAL */
package ori_lrr_tb_pkg;

  import ori_tb_flit_pkg::*;
  import ori_link_agent_pkg::*;
  import ori_lr_tb_pkg::*;
  import ori_router_tb_pkg::ori_router_sb;

  `include "ori_lrr_env.sv"
  `include "ori_lrr_test.sv"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
