// ori_lr_tb_pkg: classes of the link-pair bench (one per file) and the names of the
// injection sites and triggers (ori_lr_inj_req).
/* verilator lint_off UNUSEDSIGNAL */
package ori_lr_tb_pkg;

  import ori_tb_flit_pkg::*;
  import ori_model_link_dpi_pkg::*;

  // Injection sites
  localparam int LrWireCtrl = 0;
  localparam int LrWireHdr = 1;
  localparam int LrWirePl = 2;
  localparam int LrWireBwd = 3;
  localparam int LrFlipHdr = 4;
  localparam int LrFlipPl = 5;
  localparam int LrInjFwd = 6;
  localparam int LrInjBwd = 7;
  // Damage of the flit granted next, before the sender (the injection site before the replay
  // buffer: the flit is offered with it on nxt_flit_i)
  localparam int LrPreHdr = 8;
  localparam int LrPrePl = 9;
  // Triggers of wire flips
  localparam int LrAny = 0;
  localparam int LrFlitNew = 1;
  localparam int LrFlitReplay = 2;
  localparam int LrFlit = 3;
  localparam int LrIdle = 4;
  localparam int LrAck = 5;
  localparam int LrNack = 6;
  localparam int LrReplayExp = 7;
  localparam int LrFlitPre = 8;  // the first sending of a flit offered with damage

  `include "ori_lr_inj_req.sv"
  `include "ori_lr_injector.sv"
  `include "ori_lr_source.sv"
  `include "ori_lr_sink.sv"
  `include "ori_lr_sb.sv"
  `include "ori_lr_env.sv"
  `include "ori_lr_test.sv"
  `include "ori_lr_single_test.sv"
  `include "ori_lr_double_test.sv"
  `include "ori_lr_ctrl_test.sv"
  `include "ori_lr_burst_test.sv"
  `include "ori_lr_replay_test.sv"
  `include "ori_lr_nack_test.sv"
  `include "ori_lr_fail_test.sv"
  `include "ori_lr_inject_test.sv"
  `include "ori_lr_soak_test.sv"
  `include "ori_lr_prelink_test.sv"
  `include "ori_lr_run_test.sv"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
