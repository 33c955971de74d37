// ori_cnt_tb_pkg: counter-node bench: the model of the specification, the test base and one
// class per test (selected by +test=NAME).
package ori_cnt_tb_pkg;
  `include "ori_cnt_model.svh"
  `include "ori_cnt_test_base.svh"
  `include "ori_cnt_test_count.svh"
  `include "ori_cnt_test_sat.svh"
  `include "ori_cnt_test_freeze.svh"
  `include "ori_cnt_test_clear.svh"
  `include "ori_cnt_test_enable.svh"
  `include "ori_cnt_test_absent.svh"
  `include "ori_cnt_test_unmapped.svh"
  `include "ori_cnt_test_fence.svh"
endpackage
