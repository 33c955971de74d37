// ori_tb_credit_counter_pkg: testbench classes of the credit counter test.
package ori_tb_credit_counter_pkg;
  `include "ori_tb_credit_counter_checker.svh"
endpackage
