// ori_secded_enc: encoder of the Oriole-NoC SECDED (Hsiao) code, as the flit document
// specifies it under "SECDED code".
// DataW data bits, ChkW = ori_pkg::secded_chk_w(DataW) check bits. The codeword is
// {chk, data}: bit i < DataW is data bit i, bit DataW + j is check bit j.
// Parity-check columns of the data bits: every ChkW-bit value of odd population count of at
// least 3, ordered by population count and then by value; data bit i takes the i-th value
// (ori_pkg::secded_data_col, the decoder's source too). The table is built at elaboration;
// check bit j is the XOR of the data bits whose column has row j set.
// Combinational, no clock and no state. Depth: one XOR tree per check bit.
`include "ori_assert.svh"

module ori_secded_enc #(
    parameter  int unsigned DataW = 64,
    localparam int unsigned ChkW  = ori_pkg::secded_chk_w(DataW)
) (
    input  logic [     DataW-1:0] data_i,  // data bits
    output logic [ChkW+DataW-1:0] cw_o     // codeword {chk, data}
);

  localparam int unsigned MinDataW = 4;
  localparam int unsigned MaxDataW = 128;

  typedef logic [DataW-1:0][ChkW-1:0] col_tbl_t;
  typedef logic [ChkW-1:0][DataW-1:0] row_tbl_t;

  // Parity-check columns of the data bits (ori_pkg::secded_data_col, shared with the decoder).
  function automatic col_tbl_t data_cols();
    col_tbl_t cols;
    for (int unsigned i = 0; i < DataW; i++) begin
      cols[i] = ChkW'(ori_pkg::secded_data_col(DataW, i));
    end
    return cols;
  endfunction

  // Row j of the data part of H: the data bits that check bit j covers.
  function automatic row_tbl_t data_rows(input col_tbl_t cols);
    row_tbl_t rows;
    for (int unsigned j = 0; j < ChkW; j++) begin
      for (int unsigned i = 0; i < DataW; i++) begin
        rows[j][i] = cols[i][j];
      end
    end
    return rows;
  endfunction

  localparam col_tbl_t DataCols = data_cols();
  localparam row_tbl_t DataRows = data_rows(DataCols);

  `ORI_ASSERT_INIT(DataWInRange, (DataW >= MinDataW) && (DataW <= MaxDataW))
  // The last data column is nonzero only if the list of odd-weight values was long enough.
  `ORI_ASSERT_INIT(ColTblComplete, DataCols[DataW-1] != '0)

  logic [ChkW-1:0] chk;

  always_comb begin : chk_calc
    for (int unsigned j = 0; j < ChkW; j++) begin
      chk[j] = ^(data_i & DataRows[j]);
    end
  end

  assign cw_o = {chk, data_i};

endmodule
