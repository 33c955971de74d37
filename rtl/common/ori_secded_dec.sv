// ori_secded_dec: decoder of the Oriole-NoC SECDED (Hsiao) code, as the flit document
// specifies it under "SECDED code" (the code of ori_secded_enc).
// Input codeword {chk, data}, ChkW = ori_pkg::secded_chk_w(DataW).
// Syndrome = H * codeword over GF(2): one XOR tree per check bit over the data bits of its row
// and the received check bit. Each codeword bit has one comparator of the syndrome against its
// constant column of H; the matching bit (data or check bit) is flipped, so cw_o is again a
// codeword. The columns are distinct, so at most one comparator matches.
//   syndrome zero:                no error, single_o = double_o = 0
//   syndrome equal to a column:   single_o = 1, the bit is corrected
//   any other nonzero syndrome:   double_o = 1, the codeword is passed through uncorrected
// Combinational, no clock and no state. Depth: XOR tree, ChkW-input AND, XOR.
`include "ori_assert.svh"

module ori_secded_dec #(
    parameter  int unsigned DataW = 64,
    localparam int unsigned ChkW  = ori_pkg::secded_chk_w(DataW)
) (
    input  logic [ChkW+DataW-1:0] cw_i,        // received codeword {chk, data}
    output logic [ChkW+DataW-1:0] cw_o,        // corrected codeword
    output logic [     DataW-1:0] data_o,      // corrected data
    output logic [      ChkW-1:0] syndrome_o,  // zero: no error
    output logic                  single_o,    // single-bit error, corrected
    output logic                  double_o     // uncorrectable
);

  localparam int unsigned CwW = ChkW + DataW;
  localparam int unsigned MinDataW = 4;
  localparam int unsigned MaxDataW = 128;

  typedef logic [CwW-1:0][ChkW-1:0] col_tbl_t;
  typedef logic [ChkW-1:0][CwW-1:0] row_tbl_t;

  // Columns of H for the whole codeword: the data columns (ori_pkg::secded_data_col, shared
  // with the encoder), followed by the unit vectors of the check bits.
  function automatic col_tbl_t cw_cols();
    col_tbl_t cols;
    for (int unsigned i = 0; i < DataW; i++) begin
      cols[i] = ChkW'(ori_pkg::secded_data_col(DataW, i));
    end
    for (int unsigned j = 0; j < ChkW; j++) begin
      cols[DataW+j]    = '0;
      cols[DataW+j][j] = 1'b1;
    end
    return cols;
  endfunction

  function automatic row_tbl_t cw_rows(input col_tbl_t cols);
    row_tbl_t rows;
    for (int unsigned j = 0; j < ChkW; j++) begin
      for (int unsigned i = 0; i < CwW; i++) begin
        rows[j][i] = cols[i][j];
      end
    end
    return rows;
  endfunction

  // Every column nonzero, of odd weight and distinct from all others: then a single-bit error
  // has a unique nonzero syndrome and a double-bit error (sum of two odd columns, even weight,
  // nonzero) never matches a column.
  function automatic bit cols_are_hsiao(input col_tbl_t cols);
    bit ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < CwW; i++) begin
      ok &= (^cols[i]) == 1'b1;
      for (int unsigned m = i + 1; m < CwW; m++) begin
        ok &= (cols[i] != cols[m]);
      end
    end
    return ok;
  endfunction

  localparam col_tbl_t CwCols = cw_cols();
  localparam row_tbl_t CwRows = cw_rows(CwCols);

  `ORI_ASSERT_INIT(DataWInRange, (DataW >= MinDataW) && (DataW <= MaxDataW))
  `ORI_ASSERT_INIT(ColTblHsiao, cols_are_hsiao(CwCols))

  logic [ChkW-1:0] syndrome;
  logic [ CwW-1:0] bit_match;  // one-hot or zero: the codeword bit in error

  always_comb begin : syndrome_calc
    for (int unsigned j = 0; j < ChkW; j++) begin
      syndrome[j] = ^(cw_i & CwRows[j]);
    end
  end

  always_comb begin : column_match
    for (int unsigned i = 0; i < CwW; i++) begin
      bit_match[i] = (syndrome == CwCols[i]);
    end
  end

  assign cw_o       = cw_i ^ bit_match;
  assign data_o     = cw_o[DataW-1:0];
  assign syndrome_o = syndrome;
  assign single_o   = |bit_match;
  assign double_o   = (|syndrome) && !single_o;

endmodule
