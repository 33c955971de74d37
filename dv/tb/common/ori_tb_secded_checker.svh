// ori_tb_secded_checker: reads the vector file that the NumPy reference (dv/model/secded_ref.py)
// wrote for one data width and compares ori_secded_enc and ori_secded_dec against every vector.
//   E data cw                                   encoder output; clean decode of cw
//   S|D base cw_in syndrome cw_out data_out single double
// For S and D lines it also checks, independently of the file's expected fields, that cw_in
// differs from base in exactly one or two bits, that base is a codeword of the encoder, that a
// single error is corrected back to base and that a double error is passed through, and it
// records which error positions were covered.
class ori_tb_secded_checker #(
    int unsigned DataW = 64,
    int unsigned ChkW  = 8
) extends ori_tb_cell_pkg::ori_tb_cell_checker;
  localparam int unsigned CwW = DataW + ChkW;
  localparam int unsigned MaxReports = 10;

  virtual ori_tb_secded_if #(DataW, ChkW) vif;
  string                                  path;
  int unsigned                            num_enc;
  int unsigned                            num_single;
  int unsigned                            num_double;
  bit                                     single_seen[CwW];
  bit                                     double_seen[CwW] [CwW];

  function new(virtual ori_tb_secded_if #(DataW, ChkW) bench_if, string vec_path);
    this.vif        = bench_if;
    this.path       = vec_path;
    this.errors     = 0;
    this.num_enc    = 0;
    this.num_single = 0;
    this.num_double = 0;
  endfunction

  function string name();
    return $sformatf("secded_%0d_%0d", CwW, DataW);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s: %s", name(), msg);
  endfunction

  // Encoder and clean decode of one codeword.
  task check_encode(logic [DataW-1:0] data, logic [CwW-1:0] cw);
    vif.enc_data  = data;
    vif.dec_cw_in = cw;
    #1;
    if (vif.enc_cw !== cw) begin
      fail($sformatf("encode data %h: cw_o %h, expected %h", data, vif.enc_cw, cw));
    end
    if (vif.dec_syndrome !== '0 || vif.dec_single !== 1'b0 || vif.dec_double !== 1'b0 ||
        vif.dec_cw_out !== cw || vif.dec_data !== data) begin
      fail($sformatf(
           "clean decode of %h: syndrome %h single %b double %b cw_o %h data_o %h",
           cw,
           vif.dec_syndrome,
           vif.dec_single,
           vif.dec_double,
           vif.dec_cw_out,
           vif.dec_data
           ));
    end
  endtask

  // Decode of a corrupted codeword; kind is "S" or "D".
  task check_error(string kind, logic [CwW-1:0] base, logic [CwW-1:0] cw_in, logic [ChkW-1:0] syn,
                   logic [CwW-1:0] cw_out, logic [DataW-1:0] data_out, logic exp_single,
                   logic exp_double);
    logic        [CwW-1:0] err_mask;
    int unsigned           first;
    int unsigned           second;
    err_mask = base ^ cw_in;
    if ((kind == "S" && $countones(
            err_mask
        ) != 1) || (kind == "D" && $countones(
            err_mask
        ) != 2)) begin
      fail($sformatf("vector file: %s line with %0d flipped bits", kind, $countones(err_mask)));
      return;
    end
    first  = CwW;
    second = CwW;
    for (int unsigned b = 0; b < CwW; b++) begin
      if (err_mask[b]) begin
        if (first == CwW) first = b;
        else second = b;
      end
    end
    if (kind == "S") single_seen[first] = 1'b1;
    else double_seen[first][second] = 1'b1;
    // The error-free base must be what the encoder makes of its data bits.
    vif.enc_data  = base[DataW-1:0];
    vif.dec_cw_in = cw_in;
    #1;
    if (vif.enc_cw !== base) begin
      fail($sformatf("encode data %h: cw_o %h, expected %h", base[DataW-1:0], vif.enc_cw, base));
    end
    if (vif.dec_syndrome !== syn || vif.dec_cw_out !== cw_out || vif.dec_data !== data_out ||
        vif.dec_single !== exp_single || vif.dec_double !== exp_double) begin
      fail($sformatf(
           {
             "%s error bits %0d,%0d of %h: got syndrome %h cw_o %h data_o %h ",
             "single %b double %b; expected %h %h %h %b %b"
           },
           kind,
           first,
           (kind == "S") ? -1 : int'(second),
           base,
           vif.dec_syndrome,
           vif.dec_cw_out,
           vif.dec_data,
           vif.dec_single,
           vif.dec_double,
           syn,
           cw_out,
           data_out,
           exp_single,
           exp_double
           ));
    end
    // The specification's outcome, independent of the file's expected fields.
    if (kind == "S" && (vif.dec_cw_out !== base || vif.dec_data !== base[DataW-1:0])) begin
      fail($sformatf("single error bit %0d of %h not corrected back to the codeword", first, base));
    end
    if (kind == "D" && (vif.dec_cw_out !== cw_in || vif.dec_data !== cw_in[DataW-1:0])) begin
      fail($sformatf("double error bits %0d,%0d of %h not passed through", first, second, base));
    end
  endtask

  task run();
    int                      fd;
    int                      code;
    string                   kind;
    int unsigned             file_k;
    int unsigned             file_r;
    int unsigned             file_enc;
    int unsigned             file_single;
    int unsigned             file_double;
    logic        [DataW-1:0] data;
    logic        [  CwW-1:0] base;
    logic        [  CwW-1:0] cw;
    logic        [  CwW-1:0] cw_out;
    logic        [DataW-1:0] data_out;
    logic        [ ChkW-1:0] syn;
    logic                    exp_single;
    logic                    exp_double;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open vector file %s", path));
      return;
    end
    code =
        $fscanf(fd, " %s %h %h %h %h %h", kind, file_k, file_r, file_enc, file_single, file_double);
    if (code != 6 || kind != "H") begin
      fail($sformatf("%s: no header line", path));
      $fclose(fd);
      return;
    end
    // The check-bit count of ori_pkg::secded_chk_w against the NumPy reference's.
    if (file_k != DataW || file_r != ChkW) begin
      fail($sformatf(
           "%s: code (%0d data, %0d check) but the bench has (%0d, %0d)",
           path,
           file_k,
           file_r,
           DataW,
           ChkW
           ));
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, " %s", kind);
      if (code != 1) break;
      if (kind == "E") begin
        code = $fscanf(fd, " %h %h", data, cw);
        if (code != 2) begin
          fail("vector file: short E line");
          break;
        end
        check_encode(data, cw);
        num_enc++;
      end else if (kind == "S" || kind == "D") begin
        code = $fscanf(fd, " %h %h %h %h %h %h %h", base, cw, syn, cw_out, data_out, exp_single,
                       exp_double);
        if (code != 7) begin
          fail($sformatf("vector file: short %s line", kind));
          break;
        end
        check_error(kind, base, cw, syn, cw_out, data_out, exp_single, exp_double);
        if (kind == "S") num_single++;
        else num_double++;
      end else begin
        fail($sformatf("vector file: unknown line kind '%s'", kind));
        break;
      end
    end
    $fclose(fd);
    if (num_enc != file_enc || num_single != file_single || num_double != file_double) begin
      fail($sformatf(
           "%s: read %0d/%0d/%0d vectors, header announces %0d/%0d/%0d",
           path,
           num_enc,
           num_single,
           num_double,
           file_enc,
           file_single,
           file_double
           ));
    end
  endtask

  function int unsigned single_positions();
    int unsigned count;
    count = 0;
    foreach (single_seen[i]) count += single_seen[i];
    return count;
  endfunction

  function int unsigned double_positions();
    int unsigned count;
    count = 0;
    foreach (double_seen[i, j]) count += double_seen[i][j];
    return count;
  endfunction

  // Figures: every error position of the (n, k) code must have been checked.
  function void report();
    $display("INFO %s: %0d encode vectors, each also decoded clean", name(), num_enc);
    $display("RESULT %s_single_positions %0d positions target >= %0d", name(), single_positions(),
             CwW);
    $display("RESULT %s_double_positions %0d pairs target >= %0d", name(), double_positions(),
             CwW * (CwW - 1) / 2);
    $display("RESULT %s_single_checked %0d vectors target >= %0d", name(), num_single, CwW);
    $display("RESULT %s_double_checked %0d vectors target >= %0d", name(), num_double,
             CwW * (CwW - 1) / 2);
    if (single_positions() != CwW) fail("not every single-bit error position was checked");
    if (double_positions() != CwW * (CwW - 1) / 2) begin
      fail("not every double-bit error pair was checked");
    end
  endfunction
endclass
