// ori_rel_inj_if: error-injection controls of one router under test (reliability
// specification, "Error injection"): the inj_t word per output port, driven by the bench in
// the place of the error-log node, and the inj_fire_o pulses of the router. cycle counts
// rising clock edges as in ori_link_if: a value sampled at edge n was visible in cycle n - 1.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_rel_inj_if (
    input logic clk_i
);
  ori_pkg::inj_t   [ori_pkg::NumPorts-1:0] inj;
  logic            [ori_pkg::NumPorts-1:0] fire;
  longint unsigned                         cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
