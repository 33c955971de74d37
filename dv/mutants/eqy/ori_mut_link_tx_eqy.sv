// ori_mut_link_tx_eqy: ori_link_tx with the link word of the edge fabric (three VCs, 91-bit
// flit), the top of the equivalence check of make mutants (eqy), read with the original and
// with the mutated ori_link_tx.
module ori_mut_link_tx_eqy (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic [93-1:0] fwd_i,
    output logic [93-1:0] fwd_o
);

  typedef struct packed {
    logic [89:0] flit;
    logic [2:0]  valid;
  } link_fwd_t;

  link_fwd_t fwd_in;
  link_fwd_t fwd_out;

  assign fwd_in = fwd_i;
  assign fwd_o  = fwd_out;

  ori_link_tx #(
      .link_fwd_t(link_fwd_t)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fwd_i (fwd_in),
      .fwd_o (fwd_out)
  );

endmodule
