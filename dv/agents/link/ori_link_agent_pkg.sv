// ori_link_agent_pkg: the link agent classes (one per file), for router, NI flit port and
// network benches. Compile after ori_tb_flit_pkg and ori_link_if (see link.f).
package ori_link_agent_pkg;

  import ori_tb_flit_pkg::*;

  `include "ori_link_item.sv"
  `include "ori_link_cb.sv"
  `include "ori_link_driver.sv"
  `include "ori_link_receiver.sv"
  `include "ori_link_monitor.sv"

endpackage
