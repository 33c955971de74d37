// ori_mi_flit_if: the NI flit port boundary of an ori_ni_mi under test, seen from the SI-side
// emulator (ori_mi_si_emu). Injection (the MI drives inj_valid and inj_*, the emulator
// inj_ready): a flit moves in a cycle with inj_valid[c] && inj_ready[c]; inj_node is the
// destination. Ejection (the emulator drives ej_valid and ej_*, the MI ej_ready); ej_node is
// the source. One channel per message class, indexed by ori_pkg::msg_class_e. Fields are
// sized to the largest legal configuration; tb.sv maps them onto the configuration's
// ni_flit_t.
interface ori_mi_flit_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NodeW = ori_pkg::MaxNodeW;
  localparam int unsigned MaxFlitW = 128;

  logic        [NumCls-1:0]               inj_valid;
  logic        [NumCls-1:0]               inj_ready;
  logic        [NumCls-1:0]               inj_head;
  logic        [NumCls-1:0]               inj_tail;
  logic        [NumCls-1:0][   NodeW-1:0] inj_node;
  logic        [NumCls-1:0][MaxFlitW-1:0] inj_payload;

  logic        [NumCls-1:0]               ej_valid;
  logic        [NumCls-1:0]               ej_ready;
  logic        [NumCls-1:0]               ej_head;
  logic        [NumCls-1:0]               ej_tail;
  logic        [NumCls-1:0]               ej_poison;
  logic        [NumCls-1:0][   NodeW-1:0] ej_node;
  logic        [NumCls-1:0][MaxFlitW-1:0] ej_payload;

  int unsigned                            cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
