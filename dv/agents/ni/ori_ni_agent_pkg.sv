// ori_ni_agent_pkg: NI-side agent for ori_ni_flit_port benches, over ori_ni_if.
//   ori_ni_packet  packet with payload, node IDs, class and cycle stamps
//   ori_ni_source  per-class packet source on the injection channels (unbounded queues)
//   ori_ni_sink    ejection sink with random ready, flit reports and packet reassembly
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

  `include "ori_ni_packet.svh"
  `include "ori_ni_source.svh"
  `include "ori_ni_sink.svh"

endpackage
