// ori_axi_agent_pkg: class-based AXI4 and AXI4-Lite agents over ori_axi_if.
//   ori_axi_item              one transaction: address phase, write beats, responses
//   ori_axi_burst             burst address sequence, byte lanes and legality rules
//   ori_axi_manager           manager: random bursts, backpressure, outstanding limit
//   ori_axi_subordinate       memory-backed subordinate: zero-wait or random latency
//   ori_axi_lite_manager      AXI4-Lite manager (single full-width beats, ID 0)
//   ori_axi_lite_subordinate  AXI4-Lite subordinate (single beats, in order)
//   ori_axi_monitor           passive transaction rebuild and channel counters; on an AXI5
//                             interface the check of the check bits the fabric drives
//   ori_axi5                  AXI5 check bits (odd parity per byte, from the reference model)
// Compile ori_axi_if.sv and ori_model_axi5_dpi_pkg before this package
// (dv/agents/axi/axi_agent.f gives the order).
// Random values come from $urandom and $urandom_range on the simulation's fixed seed.
package ori_axi_agent_pkg;

  localparam int unsigned MaxAddrW = 64;
  localparam int unsigned MaxDataW = 128;
  localparam int unsigned MaxStrbW = MaxDataW / 8;
  localparam int unsigned MaxIdW = 16;
  localparam int unsigned MaxUserW = 8;
  localparam int unsigned MaxPoisonW = MaxDataW / 64;
  localparam int unsigned MaxAddrChkW = MaxAddrW / 8;

  import ori_model_axi5_dpi_pkg::*;

  `include "ori_axi5.svh"
  `include "ori_axi_item.svh"
  `include "ori_axi_burst.svh"
  `include "ori_axi_manager.svh"
  `include "ori_axi_subordinate.svh"
  `include "ori_axi_lite_manager.svh"
  `include "ori_axi_lite_subordinate.svh"
  `include "ori_axi_monitor.svh"

endpackage
