// ori_top_hook_probe_pkg: totals of the probes that the top-level bench binds into every clock
// gate (ori_top_gate_probe in ori_tech_clkgate) and every reset synchronizer
// (ori_top_rst_probe in ori_rst_sync) of the fabric, for the clock-gating and scan tests.
//   gates, rst_syncs            instances that registered at time zero
//   clk_edges, gclk_edges       rising edges of the gates' input clocks and output clocks,
//                               summed over every gate: their difference is the number of
//                               edges the gates suppressed
//   test_en_low_edges           input clock edges of a gate whose test enable was low
//   check_req                   a test increments it to make every reset-synchronizer probe
//                               compare its output with its pin reset once (rst_checked,
//                               rst_mismatch, rst_pin_low count the outcomes)
package ori_top_hook_probe_pkg;

  int unsigned gates = 0;
  int unsigned rst_syncs = 0;
  longint unsigned clk_edges = 0;
  longint unsigned gclk_edges = 0;
  longint unsigned test_en_low_edges = 0;
  int unsigned check_req = 0;
  int unsigned rst_checked = 0;
  int unsigned rst_mismatch = 0;
  int unsigned rst_pin_low = 0;

  function automatic longint unsigned gated_edges();
    return clk_edges - gclk_edges;
  endfunction

endpackage
