// ori_rel_net_if: error-injection controls and error events of the network under test, for
// the network injection test. inj (per router and output port) and ni_inj (per router, the
// NI flit port's injection side) are driven by the test in the place of the error-log nodes;
// the bench module copies the inj_fire_o of the routers and NI flit ports and the error events
// of the routers and NI ejection ports (NI entries indexed by router) into it. Arrays are sized to
// ori_pkg::MaxRouters; entries of absent routers and endpoints are zero.
// cycle counts rising clock edges as in ori_link_if.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_rel_net_if (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned MaxR = ori_pkg::MaxRouters;
  localparam int unsigned NumP = ori_pkg::NumPorts;

  ori_pkg::inj_t     [MaxR-1:0][NumP-1:0] inj;
  logic              [MaxR-1:0][NumP-1:0] fire;
  ori_pkg::err_evt_t [MaxR-1:0][NumP-1:0] hdr_err;
  ori_pkg::err_evt_t [MaxR-1:0][NumP-1:0] pl_err;
  ori_pkg::err_evt_t [MaxR-1:0]           ni_hdr_err;
  ori_pkg::err_evt_t [MaxR-1:0]           ni_pl_err;
  ori_pkg::inj_t     [MaxR-1:0]           ni_inj;
  logic              [MaxR-1:0]           ni_fire;
  longint unsigned                        cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
