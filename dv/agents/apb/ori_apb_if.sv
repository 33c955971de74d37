// ori_apb_if: APB4 signal bundle for the class-based APB manager (ori_apb_agent_pkg). Address
// and data are 32 bits, the APB4 maximum; ori_apb_if_adapter maps them onto a design's
// ORI_TYPEDEF_APB request and response structs, low address bits first.
// A transfer completes in an access phase (psel and penable high) with pready high, sampled
// at the rising edge that ends the cycle. cycle counts rising clock edges from time zero.
// The manager class drives and samples these signals through a virtual interface, which the
// linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_apb_if (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;

  // Manager to subordinate
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic        [AddrW-1:0] paddr;
  logic        [DataW-1:0] pwdata;
  logic        [StrbW-1:0] pstrb;
  logic        [      2:0] pprot;
  // Subordinate to manager
  logic                    pready;
  logic        [DataW-1:0] prdata;
  logic                    pslverr;

  int unsigned             cycle;

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
