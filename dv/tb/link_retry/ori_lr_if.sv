// ori_lr_if: the signals of one link pair (sender, wire, receiver) as the link-pair bench
// drives and samples them (link document, "Module ports"). Bench-driven: grant, offered flit,
// flit and control-word injections, the wire flips, the receiver buffer's credits. Mirrored
// from the design: every output of both modules and the words on the wire. Flits are
// ori_tb_flit_pkg flit vectors with the configuration's layout in the low bits; the forward
// control codeword {lnk, valid} and the backward codeword are given in the low bits of
// 32-bit words, bit i as the link document numbers it.
// cycle counts rising clock edges, as ori_link_if does.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_lr_if (
    input logic clk_i
);
  import ori_tb_flit_pkg::*;

  logic                                 rst_n;
  longint unsigned                      cycle;
  // Bench-driven sender inputs
  logic                [NumVc-1:0]      consume;
  logic                [NumVc-1:0]      nxt_valid;
  flit_vec_t                            nxt_flit;
  flit_vec_t                            flit_flip;
  ori_pkg::link_inj_t                   tx_inj;
  // Bench-driven receiver inputs
  ori_pkg::link_inj_t                   rx_inj;
  logic                [NumVc-1:0]      leave;
  logic                [NumVc-1:0]      disc_sel;  // disc_i = acc_o for the flit's VC
  // Wire flips of the cycle
  logic                [     31:0]      ctrl_mask;
  flit_vec_t                            flit_mask;
  logic                [     31:0]      bwd_mask;
  // Sender outputs
  logic                [NumVc-1:0]      credit_avail;
  logic                [NumVc-1:0]      enter_valid;
  logic                                 tx_fire;
  logic                [     31:0]      tx_ctrl;  // {lnk, valid} of out_fwd_o
  flit_vec_t                            tx_flit;
  ori_pkg::link_evt_t                   tx_evt;
  ori_pkg::link_perf_t                  tx_perf;
  logic                                 tx_busy;
  // Wire
  logic                [     31:0]      wire_ctrl;
  logic                [NumVc-1:0]      wire_valid;
  flit_vec_t                            wire_flit;
  logic                                 hdr_bad;
  // Receiver outputs
  logic                                 acc;
  logic                [NumVc-1:0]      disc;
  logic                [     31:0]      rx_bwd;  // lnk of in_bwd_o
  ori_pkg::link_evt_t                   rx_evt;
  logic                                 rx_fire;
  logic                                 rx_busy;
  // Credit accounting of the bench (for the conservation assertion of the top)
  logic                [NumVc-1:0][7:0] occupancy;  // flits in the receiver buffer model
  logic                                 settled;  // nothing in flight for long enough

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
