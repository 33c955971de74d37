// ori_ni_agent_pkg: NI-side agent for ori_ni_flit_port benches, over ori_ni_if.
//   ori_ni_packet  packet with payload, node IDs, class and cycle stamps
//   ori_ni_source  per-class packet source on the injection channels (unbounded queues)
//   ori_ni_sink    ejection sink with random ready, flit reports and packet reassembly
//   ori_ni_layout  packet builders and parsers of the AXI network interface layouts (request,
//                  W, B, R, with slot and epoch)
// Compile ori_ni_if.sv before this package (dv/agents/ni/ni_agent.f gives the order) and
// connect the interface to the port with ori_ni_if_adapter. Under Verilator 5.052 a
// `wait (obj.member ...)` on a class member can be evaluated before the handle is set; poll
// with `while (...) @(posedge clk);` instead.
package ori_ni_agent_pkg;

  localparam int unsigned MaxDataW = 128;

  // One flit taken by ori_ni_sink.
  typedef struct {
    int unsigned                  cls;
    bit                           head;
    bit                           tail;
    bit                           poison;
    logic [ori_pkg::MaxNodeW-1:0] node;
    logic [MaxDataW-1:0]          payload;
    int unsigned                  cycle;
  } ori_ni_rx_flit_t;

  // AXI beat bounds of the layouts (ori_pkg::cfg_is_legal bounds axi_data_w at 128).
  localparam int unsigned MaxBeatDataW = 128;
  localparam int unsigned MaxBeatStrbW = MaxBeatDataW / 8;

  // Request packet fields (AW or AR); rest: nonzero bits above the fields.
  typedef struct {
    bit        is_ar;
    bit [3:0]  tag;
    bit [3:0]  slot;
    bit [3:0]  epoch;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
    bit [3:0]  cache;
    bit [2:0]  prot;
    bit [3:0]  qos;
    bit [7:0]  user;
    bit [63:0] addr;
    bit        rest;
  } ori_ni_req_t;

  // W head fields.
  typedef struct {
    bit [3:0] tag;
    bit [3:0] slot;
    bit [3:0] epoch;
    bit [3:0] beats_m1;
    bit       partial;
    bit [7:0] user;
    bit       rest;
  } ori_ni_whead_t;

  // B flit or R head fields (beats_m1 0 and last 1 for a B).
  typedef struct {
    bit       is_r;
    bit [3:0] tag;
    bit [3:0] slot;
    bit [3:0] epoch;
    bit [1:0] resp;
    bit [3:0] beats_m1;
    bit       last;
    bit [7:0] user;
    bit       rest;
  } ori_ni_rsp_t;

  `include "ori_ni_packet.svh"
  `include "ori_ni_source.svh"
  `include "ori_ni_sink.svh"
  `include "ori_ni_layout.svh"

endpackage
