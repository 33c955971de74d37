// ori_tb_fifo_pkg: testbench classes of the FIFO test.
package ori_tb_fifo_pkg;
  `include "ori_tb_fifo_checker.svh"
endpackage
