// ori_top_ctl_if: clocks and resets of the top-level bench (tb_top), driven by the test
// through the environment. clk_noc is the 500 MHz NoC clock; cycle counts its rising edges.
// The resets are active low and asynchronous; the test asserts and releases them.
// irq_error and irq_timeout are the fabric's interrupt outputs (driven by the harness).
// qreq, qack and scan_en are the hooks of the quiesce and scan ports: the harness connects
// them to the top's qreq_i, qack_o and scan_en_i; until a test drives them, qreq and
// scan_en are 0. scan_mode drives the fabric's scan_mode_i (0 until a test sets it).
interface ori_top_ctl_if (
    input logic clk_noc,
    input logic clk_cfg
);

  localparam int unsigned MaxEp = 32;

  logic                    rst_noc_n;
  logic                    rst_cfg_n;
  logic        [MaxEp-1:0] rst_ep_n;
  int unsigned             cycle;
  logic                    irq_error;
  logic                    irq_timeout;
  logic        [MaxEp-1:0] qreq;
  logic        [MaxEp-1:0] qack;
  logic                    scan_en;
  logic                    scan_mode;

  initial begin
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_noc_n = 1'b1;
    rst_cfg_n = 1'b1;
    rst_ep_n  = '1;
    rst_noc_n <= #100ps 1'b0;
    rst_cfg_n <= #100ps 1'b0;
    rst_ep_n  <= #100ps '0;
    cycle     = 0;
    qreq      = '0;
    scan_en   = 1'b0;
    scan_mode = 1'b0;
  end
  always @(posedge clk_noc) cycle <= cycle + 1;

endinterface
