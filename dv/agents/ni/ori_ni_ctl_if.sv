// ori_ni_ctl_if: control and observation of one network interface under test (MI or SI
// bench). The test drives rst_n (active low, applied asynchronously, released after a rising
// edge), the timeout timebase (a one-cycle tick every prescale + 1 cycles from a free-running
// phase counter; timeout_limit and sub_timeout_limit in ticks, 0: off), the quiesce request
// level, the SI's fence-clear pulse, the endpoint reset of the AXI port's checker (ep_rst_n: a
// test that resets the endpoint agent resets the checker's bookkeeping with it) and the MI's
// node register port (one access at a time).
// The NI's event pulses are counted here while rst_n is high, per ori_pkg::ni_evt_t kind,
// with the cycle of the last timeout, late_drop, lost_rsp and sub_timeout pulse.
interface ori_ni_ctl_if (
    input logic clk_i
);

  logic                                       rst_n;
  // Timeout timebase
  int unsigned                                prescale;
  logic               [ori_pkg::TimeoutW-1:0] timeout_limit;
  logic               [ori_pkg::TimeoutW-1:0] sub_timeout_limit;
  int unsigned                                tick_phase;
  logic                                       timeout_tick;
  // Quiesce and fence
  logic                                       quiesce_req;
  logic                                       quiesce_ack;
  logic                                       idle;
  logic                                       fence_clear;
  logic                                       ep_rst_n;
  ori_pkg::ni_stat_t                          stat;
  // Node register port (MI)
  ori_pkg::node_req_t                         node_req;
  ori_pkg::node_rsp_t                         node_rsp;
  // Events
  ori_pkg::ni_evt_t                           evt;
  int unsigned                                cycle;
  int unsigned                                n_proto;
  int unsigned                                n_decerr;
  int unsigned                                n_poison;
  int unsigned                                n_discard;
  int unsigned                                n_timeout;
  int unsigned                                n_late_drop;
  int unsigned                                n_lost_rsp;
  int unsigned                                n_sub_timeout;
  int unsigned                                last_timeout_cycle;
  int unsigned                                last_late_drop_cycle;
  int unsigned                                last_lost_rsp_cycle;
  int unsigned                                last_sub_timeout_cycle;

  initial begin
    prescale               = 63;
    timeout_limit          = '0;
    sub_timeout_limit      = '0;
    tick_phase             = 0;
    quiesce_req            = 1'b0;
    fence_clear            = 1'b0;
    ep_rst_n               = 1'b1;
    node_req               = '0;
    cycle                  = 0;
    n_proto                = 0;
    n_decerr               = 0;
    n_poison               = 0;
    n_discard              = 0;
    n_timeout              = 0;
    n_late_drop            = 0;
    n_lost_rsp             = 0;
    n_sub_timeout          = 0;
    last_timeout_cycle     = 0;
    last_late_drop_cycle   = 0;
    last_lost_rsp_cycle    = 0;
    last_sub_timeout_cycle = 0;
  end

  assign timeout_tick = (tick_phase == prescale);

  always @(posedge clk_i) begin
    cycle      <= cycle + 1;
    tick_phase <= (tick_phase >= prescale) ? 0 : tick_phase + 1;
    if (rst_n === 1'b1) begin
      n_proto   <= n_proto + 32'(evt.proto_err);
      n_decerr  <= n_decerr + 32'(evt.decerr);
      n_poison  <= n_poison + 32'(evt.poison_rsp);
      n_discard <= n_discard + 32'(evt.discard);
      if (evt.timeout) begin
        n_timeout          <= n_timeout + 1;
        last_timeout_cycle <= cycle;
      end
      if (evt.late_drop) begin
        n_late_drop          <= n_late_drop + 1;
        last_late_drop_cycle <= cycle;
      end
      if (evt.lost_rsp) begin
        n_lost_rsp          <= n_lost_rsp + 1;
        last_lost_rsp_cycle <= cycle;
      end
      if (evt.sub_timeout) begin
        n_sub_timeout          <= n_sub_timeout + 1;
        last_sub_timeout_cycle <= cycle;
      end
    end
  end

  // One pulse of fence_clear in the next cycle.
  task automatic pulse_fence_clear();
    @(posedge clk_i);
    fence_clear <= 1'b1;
    @(posedge clk_i);
    fence_clear <= 1'b0;
  endtask

endinterface
