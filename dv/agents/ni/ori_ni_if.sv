// ori_ni_if: class channels of one NI flit port (ori_ni_flit_port), for the NI-side agent
// (ori_ni_agent_pkg). One channel per message class on each side, indexed by
// ori_pkg::msg_class_e. Fields are sized to the largest legal configuration (node MaxNodeW
// bits, payload MaxDataW bits); ori_ni_if_adapter maps them to a configuration's ni_flit_t.
//
// Injection (agent drives inj_valid and inj_*, the port drives inj_ready): a flit moves in a
// cycle with inj_valid[c] && inj_ready[c]; inj_node is the destination.
// Ejection (port drives ej_valid and ej_*, the agent drives ej_ready): a flit moves in a cycle
// with ej_valid[c] && ej_ready[c]; ej_node is the source.
// cycle counts rising clock edges from time zero: sampled at a rising edge, it is the index of
// the cycle that this edge ends, the cycle in which the sampled handshake took place.
interface ori_ni_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NodeW = ori_pkg::MaxNodeW;
  localparam int unsigned MaxDataW = 128;  // bound of flit_data_w in ori_pkg::cfg_is_legal

  // Injection channels
  logic        [NumCls-1:0]               inj_valid;
  logic        [NumCls-1:0]               inj_ready;
  logic        [NumCls-1:0]               inj_head;
  logic        [NumCls-1:0]               inj_tail;
  logic        [NumCls-1:0]               inj_poison;
  logic        [NumCls-1:0][   NodeW-1:0] inj_node;
  logic        [NumCls-1:0][MaxDataW-1:0] inj_payload;

  // Ejection channels
  logic        [NumCls-1:0]               ej_valid;
  logic        [NumCls-1:0]               ej_ready;
  logic        [NumCls-1:0]               ej_head;
  logic        [NumCls-1:0]               ej_tail;
  logic        [NumCls-1:0]               ej_poison;
  logic        [NumCls-1:0][   NodeW-1:0] ej_node;
  logic        [NumCls-1:0][MaxDataW-1:0] ej_payload;

  // Cycle counter shared by the source and the sink of this port.
  int unsigned                            cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
