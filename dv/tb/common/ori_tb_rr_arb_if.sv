// ori_tb_rr_arb_if: testbench interface of one ori_rr_arb instance. The checker drives the
// inputs after the falling clock edge and samples the grant before the rising edge.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_rr_arb_if #(
    parameter int unsigned NumReq    = 4,
    parameter int unsigned NumLevels = 1
) (
    input logic clk
);
  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);

  logic                         rst_n;
  logic [NumReq-1:0]            req;
  logic [NumReq-1:0][PrioW-1:0] prio;
  logic                         update;
  logic [NumReq-1:0]            gnt;
  logic [  IdxW-1:0]            gnt_idx;
  logic                         gnt_valid;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
