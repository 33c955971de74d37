// ori_top_ctl_if: clocks and resets of the top-level bench (tb_top), driven by the test
// through the environment. clk_noc is the 500 MHz NoC clock; cycle counts its rising edges.
// The resets are active low and asynchronous; the test asserts and releases them.
interface ori_top_ctl_if (
    input logic clk_noc,
    input logic clk_cfg
);

  localparam int unsigned MaxEp = 32;

  logic                    rst_noc_n;
  logic                    rst_cfg_n;
  logic        [MaxEp-1:0] rst_ep_n;
  int unsigned             cycle;

  initial cycle = 0;
  always @(posedge clk_noc) cycle <= cycle + 1;

endinterface
