// ori_mi_tb_pkg: unit bench of ori_ni_mi at its NI flit port boundary (AXI network interface
// specification). The manager agent (ori_axi_agent_pkg) drives the AXI port; the SI-side
// emulator takes the request and W packets and answers with B and R packets in the layouts of
// the specification; the scoreboard takes every expected outcome from the reference model.
//   ori_mi_layout         packet layouts, written from the specification
//   ori_mi_rec            scoreboard record of one transaction
//   ori_mi_scoreboard     checks at both boundaries
//   ori_mi_si_emu         SI-side emulator on the flit port
//   ori_mi_env            components and clock loop
//   ori_mi_base_test, ori_mi_random_test, ori_mi_directed_test, ori_mi_stream_test,
//   ori_mi_reset_test, ori_mi_timeout_test, ori_mi_region_test
//                         tests, chosen by +mi_test=random|directed|stream|reset|timeout|region
package ori_mi_tb_pkg;

  import ori_axi_agent_pkg::*;

  // Decoded request packet.
  typedef struct {
    bit        is_ar;
    bit [3:0]  tag;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
    bit [3:0]  cache;
    bit [2:0]  prot;
    bit [3:0]  qos;
    bit [7:0]  user;
    bit [63:0] addr;
    bit [3:0]  wseq;   // AW only
    bit        rest;   // nonzero bits above the fields
  } ori_mi_req_t;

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

  `include "ori_mi_layout.svh"
  `include "ori_mi_rec.svh"
  `include "ori_mi_scoreboard.svh"
  `include "ori_mi_si_emu.svh"
  `include "ori_mi_env.svh"
  `include "ori_mi_base_test.svh"
  `include "ori_mi_random_test.svh"
  `include "ori_mi_directed_test.svh"
  `include "ori_mi_stream_test.svh"
  `include "ori_mi_reset_test.svh"
  `include "ori_mi_timeout_test.svh"
  `include "ori_mi_region_test.svh"

endpackage
