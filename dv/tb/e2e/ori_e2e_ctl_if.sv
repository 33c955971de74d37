// ori_e2e_ctl_if: timeout timebase and event counts of the end-to-end bench. The timebase
// ticks for one cycle every prescale + 1 cycles from a free-running phase counter and is
// broadcast to every NI with the limit in ticks (0: off), as ori_cfg does; the test sets both.
// The SI's subordinate limit is set here too. The bench counts each endpoint's timeout,
// late_drop, discard, lost_rsp and sub_timeout pulses (index = endpoint).
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
interface ori_e2e_ctl_if (
    input logic clk_i
);

  localparam int unsigned MaxEp = 32;

  int unsigned                         prescale;
  logic        [ori_pkg::TimeoutW-1:0] timeout_limit;
  logic        [ori_pkg::TimeoutW-1:0] sub_timeout_limit;
  int unsigned                         tick_phase;
  logic                                timeout_tick;
  int unsigned                         n_timeout         [MaxEp];
  int unsigned                         n_late_drop       [MaxEp];
  int unsigned                         n_discard         [MaxEp];
  int unsigned                         n_lost_rsp        [MaxEp];
  // Per endpoint: the SI's fence-clear pulse and the endpoint reset of its AXI checker
  logic                                fence_clear       [MaxEp];
  logic                                ep_rst_n          [MaxEp];
  int unsigned                         n_sub_timeout     [MaxEp];

  initial begin
    prescale          = 63;
    timeout_limit     = ori_pkg::TimeoutW'(1000);
    sub_timeout_limit = ori_pkg::TimeoutW'(512);
    tick_phase        = 0;
    for (int e = 0; e < MaxEp; e++) begin
      n_timeout[e]     = 0;
      n_late_drop[e]   = 0;
      n_discard[e]     = 0;
      n_lost_rsp[e]    = 0;
      fence_clear[e]   = 1'b0;
      ep_rst_n[e]      = 1'b1;
      n_sub_timeout[e] = 0;
    end
  end

  assign timeout_tick = (tick_phase == prescale);

  always @(posedge clk_i) tick_phase <= (tick_phase >= prescale) ? 0 : tick_phase + 1;

  function automatic int unsigned total(input int unsigned cnt[MaxEp]);
    int unsigned n;
    n = 0;
    for (int e = 0; e < MaxEp; e++) n += cnt[e];
    return n;
  endfunction

endinterface
