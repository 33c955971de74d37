// ori_si_tb_if: reset control, timeout timebase and event pulses of the SI bench (tb_si.sv).
// Driven and read by the bench classes through a virtual interface. The timebase ticks for one
// cycle every prescale + 1 cycles from a free-running phase counter; timeout_limit is in ticks
// (0: off). The SI's event pulses are counted while rst_ni is high.
/* verilator lint_off UNUSEDSIGNAL */
interface ori_si_tb_if (
    input logic clk_i
);

  logic                                     rst_ni;
  ori_pkg::ni_evt_t                         evt;
  int unsigned                              prescale;
  logic             [ori_pkg::TimeoutW-1:0] timeout_limit;
  int unsigned                              tick_phase;
  logic                                     timeout_tick;
  int unsigned                              n_proto;
  int unsigned                              n_decerr;
  int unsigned                              n_poison;
  int unsigned                              n_discard;

  initial begin
    prescale      = 63;
    timeout_limit = ori_pkg::TimeoutW'(1000);
    tick_phase    = 0;
    n_proto       = 0;
    n_decerr      = 0;
    n_poison      = 0;
    n_discard     = 0;
  end

  assign timeout_tick = (tick_phase == prescale);

  always @(posedge clk_i) begin
    tick_phase <= (tick_phase >= prescale) ? 0 : tick_phase + 1;
    if (rst_ni === 1'b1) begin
      n_proto   <= n_proto + 32'(evt.proto_err);
      n_decerr  <= n_decerr + 32'(evt.decerr);
      n_poison  <= n_poison + 32'(evt.poison_rsp);
      n_discard <= n_discard + 32'(evt.discard);
    end
  end

endinterface
