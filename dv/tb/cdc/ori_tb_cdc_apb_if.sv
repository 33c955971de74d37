// ori_tb_cdc_apb_if: the two APB4 ports of ori_apb_cdc as the testbench sees them: the
// configuration-side port (cfg_*, the bench is the APB manager) and the NoC-side port (noc_*,
// the bench is the register block), each as flat request and response fields.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_cdc_apb_if #(
    parameter int unsigned AddrW = 32,
    parameter int unsigned DataW = 32
) (
    input logic cfg_clk,
    input logic noc_clk
);
  // Configuration side: the bench drives the request
  logic               cfg_rst_n;
  logic               cfg_psel;
  logic               cfg_penable;
  logic               cfg_pwrite;
  logic [  AddrW-1:0] cfg_paddr;
  logic [  DataW-1:0] cfg_pwdata;
  logic [DataW/8-1:0] cfg_pstrb;
  logic [        2:0] cfg_pprot;
  logic               cfg_pready;
  logic [  DataW-1:0] cfg_prdata;
  logic               cfg_pslverr;
  // NoC side: the bench drives the response
  logic               noc_rst_n;
  logic               noc_psel;
  logic               noc_penable;
  logic               noc_pwrite;
  logic [  AddrW-1:0] noc_paddr;
  logic [  DataW-1:0] noc_pwdata;
  logic [DataW/8-1:0] noc_pstrb;
  logic [        2:0] noc_pprot;
  logic               noc_pready;
  logic [  DataW-1:0] noc_prdata;
  logic               noc_pslverr;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
