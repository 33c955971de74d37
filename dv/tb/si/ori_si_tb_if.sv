// ori_si_tb_if: reset control and event pulses of the SI bench (tb_si.sv).
// Driven and read by the bench classes through a virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_si_tb_if (
    input logic clk_i
);

  logic             rst_ni;
  ori_pkg::ni_evt_t evt;

endinterface
