// ori_apb_agent_pkg: class-based APB4 manager agent over ori_apb_if.
//   ori_apb_manager  blocking read and write transfers with random idle cycles between them
// Compile ori_apb_if.sv before this package (dv/agents/apb/apb_agent.f gives the order) and
// connect the interface to the design's port with ori_apb_if_adapter.
// Random values come from $urandom and $urandom_range on the simulation's fixed seed.
package ori_apb_agent_pkg;

  // Statistics fields (last_wait, last_cycle) are read by tests, outside this package.
  /* verilator lint_off UNUSEDSIGNAL */
  `include "ori_apb_manager.svh"
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
