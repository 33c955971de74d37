// ori_ni_tb_if: reset and the non-link outputs of one ori_ni_flit_port or ori_link_rx bench,
// as plain vectors so that the test classes need no type parameters. The links themselves use
// ori_link_if (link agent) and the class channels ori_ni_if (NI agent).
//   rst_ni        driven by the test (nonblocking, after a rising edge); the bench top feeds it
//                 to the design and to the agents' interfaces
//   hdr_err, pl_err  error events of the ejection port (or of ori_link_rx)
//   acc_*, disc   outputs of ori_link_rx (its unit bench only); acc_flit in the layout of
//                 ori_tb_flit_pkg
// The classes sample at the rising edge and see the values of the cycle that the edge ends;
// cycle is the index of that cycle (it counts edges like ori_link_if and ori_ni_if).
interface ori_ni_tb_if (
    input logic clk_i
);

  localparam int unsigned NumVc = ori_tb_flit_pkg::NumVc;

  logic                                   rst_ni;
  ori_pkg::err_evt_t                      hdr_err;
  ori_pkg::err_evt_t                      pl_err;
  logic                       [NumVc-1:0] acc_valid;
  ori_tb_flit_pkg::flit_vec_t             acc_flit;
  logic                                   acc_clean;
  logic                       [NumVc-1:0] disc;

  int unsigned                            cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
