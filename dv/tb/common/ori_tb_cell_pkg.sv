// ori_tb_cell_pkg: the checker base class and the verdict of the common-cell benches.
package ori_tb_cell_pkg;
  import ori_tb_util_pkg::ori_tb_finish;

  `include "ori_tb_cell_checker.svh"
  `include "ori_tb_cell_runs.svh"
endpackage
