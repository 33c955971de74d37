// ori_router_ctl_if: clock, reset, node register port and error event outputs of the router
// under test, for the router bench classes. rst_n is driven by the bench (active low).
// cycle counts rising clock edges as in ori_link_if. clkgate_en, scan_mode and scan_en drive the
// router's clock-gating and test inputs (the bench sets them, tests may change them); perf and
// gated are the router's event outputs; gclk_edges counts rising edges of the router's gated
// clock (a probe on the clock gate's output).
// The signals are read by the bench classes through a virtual interface, which lint does not
// follow.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_router_ctl_if (
    input logic clk_i
);
  logic                                        rst_n;
  ori_pkg::node_req_t                          node_req;
  ori_pkg::node_rsp_t                          node_rsp;
  ori_pkg::err_evt_t   [ori_pkg::NumPorts-1:0] hdr_err;
  ori_pkg::err_evt_t   [ori_pkg::NumPorts-1:0] pl_err;
  longint unsigned                             cycle;
  logic                                        clkgate_en;
  logic                                        scan_mode;
  logic                                        scan_en;
  ori_pkg::port_perf_t [ori_pkg::NumPorts-1:0] perf;
  logic                                        gated;
  longint unsigned                             gclk_edges;

  initial cycle = 0;
  initial gclk_edges = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
