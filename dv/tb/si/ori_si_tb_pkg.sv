// ori_si_tb_pkg: classes of the SI bench (dv/tb/si): transactions, the ejection-side flit
// driver, the subordinates, the scoreboard and the tests (the packet layouts are the NI
// agent's ori_ni_layout). Needs
// ori_axi_agent_pkg and ori_ni_agent_pkg (dv/tb/si/si_tb.f gives the order).
// Members of the bench's classes are written in one class and read in another, which the
// per-variable lint reports as undriven or unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package ori_si_tb_pkg;

  import ori_axi_agent_pkg::ori_axi_item;
  import ori_axi_agent_pkg::ori_axi_burst;
  import ori_axi_agent_pkg::ori_axi_subordinate;
  import ori_axi_agent_pkg::ori_axi_monitor;
  import ori_axi_agent_pkg::ori_axi_lite_subordinate;
  import ori_ni_agent_pkg::ori_ni_packet;
  import ori_ni_agent_pkg::ori_ni_sink;
  import ori_ni_agent_pkg::ori_ni_layout;
  import ori_ni_agent_pkg::ori_ni_req_t;
  import ori_ni_agent_pkg::ori_ni_whead_t;
  import ori_ni_agent_pkg::ori_ni_rsp_t;

  localparam int unsigned MaxPayW = 128;  // flit payload bound of the NI agent
  localparam int unsigned MaxDataW = ori_axi_agent_pkg::MaxDataW;
  localparam int unsigned MaxStrbW = ori_axi_agent_pkg::MaxStrbW;
  localparam int unsigned MaxIdW = ori_axi_agent_pkg::MaxIdW;

  // One flit at the SI's ejection inputs: node is the source.
  typedef struct {
    bit                 head;
    bit                 tail;
    bit                 poison;
    int unsigned        node;
    logic [MaxPayW-1:0] payload;
  } ori_si_flit_t;

  `include "ori_si_txn.svh"
  `include "ori_si_rx_pkt.svh"
  `include "ori_si_resp_map.svh"
  `include "ori_si_sub.svh"
  `include "ori_si_lite_sub.svh"
  `include "ori_si_flit_drv.svh"
  `include "ori_si_scoreboard.svh"
  `include "ori_si_test.svh"
  `include "ori_si_pairing_test.svh"
  `include "ori_si_order_full_test.svh"
  `include "ori_si_fence_test.svh"
  `include "ori_si_quiesce_test.svh"
  `include "ori_si_reset_evt_test.svh"
  `include "ori_si_timer_test.svh"

endpackage
