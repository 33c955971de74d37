// ori_tb_secded_if: testbench interface around one ori_secded_enc / ori_secded_dec pair.
// Combinational: the checker drives enc_data and dec_cw_in and samples the outputs after a
// delay.
// The bench class drives and samples these signals through a virtual interface, which
// the linter's driver and use analysis does not follow.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface ori_tb_secded_if #(
    parameter int unsigned DataW = 64,
    parameter int unsigned ChkW  = 8
) ();
  localparam int unsigned CwW = DataW + ChkW;

  // Encoder
  logic [DataW-1:0] enc_data;
  logic [  CwW-1:0] enc_cw;
  // Decoder
  logic [  CwW-1:0] dec_cw_in;
  logic [  CwW-1:0] dec_cw_out;
  logic [DataW-1:0] dec_data;
  logic [ ChkW-1:0] dec_syndrome;
  logic             dec_single;
  logic             dec_double;
endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
