// ori_mut_link_tx_eqy: ori_link_tx with the link word of the edge fabric (three VCs, 90-bit
// flit, the one-bit lnk field of cfg.link_retry = 0), the top of the equivalence check of make
// mutants (eqy), read with the original and with the mutated ori_link_tx. Its outputs are the
// link word's flit and valid: ori_link_tx is instantiated only with cfg.link_retry = 0 (the
// router output and the NI injection port use the link sender otherwise), where the lnk field
// is driven 0 and read by nothing (link document, "Configuration").
module ori_mut_link_tx_eqy (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic [94-1:0] fwd_i,
    output logic [93-1:0] fwd_o
);

  typedef struct packed {
    logic        lnk;
    logic [89:0] flit;
    logic [2:0]  valid;
  } link_fwd_t;

  link_fwd_t fwd_in;
  link_fwd_t fwd_out;
  logic      unused_lnk;

  assign fwd_in     = fwd_i;
  assign fwd_o      = {fwd_out.flit, fwd_out.valid};
  assign unused_lnk = fwd_out.lnk;

  ori_link_tx #(
      .link_fwd_t(link_fwd_t)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fwd_i (fwd_in),
      .fwd_o (fwd_out)
  );

endmodule
