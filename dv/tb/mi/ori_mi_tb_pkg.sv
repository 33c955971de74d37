// ori_mi_tb_pkg: unit bench of ori_ni_mi at its NI flit port boundary (AXI network interface
// specification). The manager agent (ori_axi_agent_pkg) drives the AXI port; the SI-side
// emulator takes the request and W packets and answers with B and R packets in the layouts of
// the specification (ori_ni_layout of the NI agent); the scoreboard takes every expected
// outcome from the reference model (address decode, and response matching by slot and epoch).
//   ori_mi_rec            scoreboard record of one transaction
//   ori_mi_scoreboard     checks at both boundaries
//   ori_mi_si_emu         SI-side emulator on the flit port
//   ori_mi_bg_traffic     background packets between the other endpoints (network bench)
//   ori_mi_env            components and clock loop
//   ori_mi_base_test and one test class per file, chosen by ori_mi_runner (+mi_test=)
package ori_mi_tb_pkg;

  import ori_axi_agent_pkg::*;
  import ori_ni_agent_pkg::ori_ni_layout;
  import ori_ni_agent_pkg::ori_ni_req_t;
  import ori_ni_agent_pkg::ori_ni_whead_t;
  import ori_ni_agent_pkg::ori_ni_rsp_t;
  import ori_ni_agent_pkg::ori_ni_packet;
  import ori_ni_agent_pkg::ori_ni_source;
  import ori_ni_agent_pkg::ori_ni_sink;

  typedef class ori_mi_rec;

  // One flit queued by the emulator on the response class.
  typedef struct {
    bit         head;
    bit         tail;
    bit         poison;
    int         node;
    bit [127:0] payload;
    ori_mi_rec  rec;
    bit         final_flit;  // last flit of the transaction's response
  } ori_mi_tx_flit_t;

  `include "ori_mi_rec.svh"
  `include "ori_mi_scoreboard.svh"
  `include "ori_mi_si_emu.svh"
  `include "ori_mi_bg_traffic.svh"
  `include "ori_mi_env.svh"
  `include "ori_mi_base_test.svh"
  `include "ori_mi_random_test.svh"
  `include "ori_mi_directed_test.svh"
  `include "ori_mi_stream_test.svh"
  `include "ori_mi_reset_test.svh"
  `include "ori_mi_timeout_test.svh"
  `include "ori_mi_region_test.svh"
  `include "ori_mi_page_test.svh"
  `include "ori_mi_lost_rsp_test.svh"
  `include "ori_mi_split_r_test.svh"
  `include "ori_mi_timeout_off_test.svh"
  `include "ori_mi_wlast_test.svh"
  `include "ori_mi_rready_test.svh"
  `include "ori_mi_quiesce_test.svh"
  `include "ori_mi_stray_test.svh"
  `include "ori_mi_runner.svh"

endpackage
