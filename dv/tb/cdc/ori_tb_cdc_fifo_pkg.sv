// ori_tb_cdc_fifo_pkg: testbench classes of the asynchronous FIFO tests.
package ori_tb_cdc_fifo_pkg;
  `include "ori_tb_cdc_fifo_checker.svh"
endpackage
