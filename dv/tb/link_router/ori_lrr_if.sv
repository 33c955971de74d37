// ori_lrr_if: the link-layer signals of every port of the router under test in the router
// link-retry bench, as the bench classes drive and sample them. Input link p: the bench's
// ori_link_sender (grant, offered flit, credit_avail_o, its link register's valid and seq),
// the wire flips of both directions, the router's receiver event. Output link p: the bench's
// ori_link_receiver (acc_o, the arriving flit, the buffer's departures), the wire flips, the
// router's sender event and counter events. Flits are ori_tb_flit_pkg flit vectors.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_lrr_if (
    input logic clk_i
);
  import ori_tb_flit_pkg::*;
  localparam int unsigned NumPorts = ori_pkg::NumPorts;

  logic                                               rst_n;
  longint unsigned                                    cycle;
  // Input links: bench sender
  logic                [NumPorts-1:0][NumVc-1:0]      in_consume;
  logic                [NumPorts-1:0][NumVc-1:0]      in_nxt_valid;
  flit_vec_t           [NumPorts-1:0]                 in_nxt_flit;
  logic                [NumPorts-1:0][NumVc-1:0]      in_avail;
  logic                [NumPorts-1:0][NumVc-1:0]      in_tx_valid;  // link register, before flips
  logic                [NumPorts-1:0][     31:0]      in_ctrl_mask;
  flit_vec_t           [NumPorts-1:0]                 in_flit_mask;
  logic                [NumPorts-1:0][     31:0]      in_bwd_mask;
  ori_pkg::link_evt_t  [NumPorts-1:0]                 in_tx_evt;  // bench sender
  ori_pkg::link_perf_t [NumPorts-1:0]                 in_tx_perf;
  logic                [NumPorts-1:0][NumVc-1:0][7:0] in_credits;  // bench sender's counters
  ori_pkg::link_evt_t  [NumPorts-1:0]                 rtr_rx_evt;  // router receiver
  // Output links: bench receiver
  logic                [NumPorts-1:0]                 out_acc;
  logic                [NumPorts-1:0][NumVc-1:0]      out_valid;  // on the wire
  flit_vec_t           [NumPorts-1:0]                 out_flit;
  logic                [NumPorts-1:0][NumVc-1:0]      out_leave;
  logic                [NumPorts-1:0][     31:0]      out_ctrl_mask;
  flit_vec_t           [NumPorts-1:0]                 out_flit_mask;
  logic                [NumPorts-1:0][     31:0]      out_bwd_mask;
  ori_pkg::link_evt_t  [NumPorts-1:0]                 out_rx_evt;  // bench receiver
  logic                [NumPorts-1:0][NumVc-1:0]      rtr_out_valid;  // router: crossbar to sender
  flit_vec_t           [NumPorts-1:0]                 rtr_out_flit;
  ori_pkg::link_evt_t  [NumPorts-1:0]                 rtr_tx_evt;  // router sender
  ori_pkg::link_perf_t [NumPorts-1:0]                 rtr_tx_perf;
  // Router error events (VC and credit layer)
  ori_pkg::err_evt_t   [NumPorts-1:0]                 hdr_err;
  ori_pkg::err_evt_t   [NumPorts-1:0]                 pl_err;

  logic                                               gated;  // router clock gate closed

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
