// ori_mi_ctl_if: control and observation of the MI bench. The test drives rst_n (active low,
// applied asynchronously, released after a rising edge), the timeout timebase (a one-cycle
// tick every prescale + 1 cycles from a free-running phase counter, and the limit in ticks,
// 0: off) and the node register port (one access at a time). The MI's event pulses are
// counted here while rst_n is high, with the cycle of the last timeout and late_drop pulse.
interface ori_mi_ctl_if (
    input logic clk_i
);

  logic                                       rst_n;
  // Timeout timebase
  int unsigned                                prescale;
  logic               [ori_pkg::TimeoutW-1:0] timeout_limit;
  int unsigned                                tick_phase;
  logic                                       timeout_tick;
  // Node register port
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
  int unsigned                                last_timeout_cycle;
  int unsigned                                last_late_drop_cycle;

  initial begin
    prescale             = 63;
    timeout_limit        = '0;
    tick_phase           = 0;
    node_req             = '0;
    cycle                = 0;
    n_proto              = 0;
    n_decerr             = 0;
    n_poison             = 0;
    n_discard            = 0;
    n_timeout            = 0;
    n_late_drop          = 0;
    last_timeout_cycle   = 0;
    last_late_drop_cycle = 0;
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
    end
  end

endinterface
