// ori_tb_cdc_chan_if: one valid/ready channel through a clock crossing, seen by the testbench:
// the source side (src_*, on src_clk) and the destination side (dst_*, on dst_clk). Data is
// the channel's payload struct as a flat vector.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_cdc_chan_if #(
    parameter int unsigned Width = 8
) (
    input logic src_clk,
    input logic dst_clk
);
  // Source side
  logic             src_valid;
  logic             src_ready;
  logic [Width-1:0] src_data;
  // Destination side
  logic             dst_valid;
  logic             dst_ready;
  logic [Width-1:0] dst_data;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
