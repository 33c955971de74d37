// tb (secded_vectors): ori_secded_enc and ori_secded_dec at the four shipped data widths,
// (16,11) and (19,13) headers, (39,32) and (72,64) payloads, against the vector files that the
// NumPy reference writes into the build folder (prepare). Every single- and double-bit error
// position of nine codewords per width is checked.
module tb;
  import ori_tb_secded_pkg::*;

  localparam int unsigned NumWidths = 4;
  localparam int unsigned Widths[NumWidths] = '{11, 13, 32, 64};
  localparam int unsigned TimeoutNs = 10_000_000;


  for (genvar g = 0; g < NumWidths; g++) begin : g_width
    localparam int unsigned DataW = Widths[g];
    localparam int unsigned ChkW = ori_pkg::secded_chk_w(DataW);

    ori_tb_secded_if #(
        .DataW(DataW),
        .ChkW (ChkW)
    ) secded_if ();

    ori_secded_enc #(
        .DataW(DataW)
    ) i_enc (
        .data_i(secded_if.enc_data),
        .cw_o  (secded_if.enc_cw)
    );

    ori_secded_dec #(
        .DataW(DataW)
    ) i_dec (
        .cw_i      (secded_if.dec_cw_in),
        .cw_o      (secded_if.dec_cw_out),
        .data_o    (secded_if.dec_data),
        .syndrome_o(secded_if.dec_syndrome),
        .single_o  (secded_if.dec_single),
        .double_o  (secded_if.dec_double)
    );

    initial begin : run
      ori_tb_secded_checker #(DataW, ChkW) vec_checker;
      vec_checker = new(secded_if, $sformatf("secded_%0d.vec", DataW));
      ori_tb_cell_pkg::ori_tb_cell_runs::run(vec_checker);
    end
  end

  initial ori_tb_cell_pkg::ori_tb_cell_runs::finish(NumWidths, "the vector checks", TimeoutNs);
endmodule
