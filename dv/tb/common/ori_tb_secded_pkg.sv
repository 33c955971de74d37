// ori_tb_secded_pkg: testbench classes of the SECDED test.
package ori_tb_secded_pkg;
  `include "ori_tb_secded_checker.svh"
endpackage
