// ori_rel_log_pkg: classes of the error-log node bench (one per file).
/* verilator lint_off UNUSEDSIGNAL */
package ori_rel_log_pkg;

  `include "ori_rel_log_model.svh"
  `include "ori_rel_log_test.svh"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
