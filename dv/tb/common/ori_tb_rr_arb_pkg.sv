// ori_tb_rr_arb_pkg: testbench classes of the round-robin arbiter test.
package ori_tb_rr_arb_pkg;
  `include "ori_tb_rr_arb_checker.svh"
endpackage
