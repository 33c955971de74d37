// ori_tb_cdc_apb_pkg: testbench classes of the APB clock-crossing test.
package ori_tb_cdc_apb_pkg;
  `include "ori_tb_cdc_apb_checker.svh"
endpackage
