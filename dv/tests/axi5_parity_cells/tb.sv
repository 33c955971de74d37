// tb (axi5_parity_cells): the AXI5 data-check and address-check cells ori_byte_parity_gen and
// ori_byte_parity_chk (common-cell document; AXI network interface specification, "AXI5
// poison and data check": chk[i] = ~^byte[i], a last partial byte with its missing high bits
// zero) against the reference model's check bits (ori_model_axi5_dpi_pkg), at the widths of
// data (32, 64, 128 bits: 4, 8, 16 byte lanes) and of an address with a partial last byte (36
// bits), all driven with the same word (low bits). Checks, on every byte lane of every width:
// all 256 values of the lane (random values elsewhere), then 20,000 random words: the
// generator's bits equal the model's; the checker reports no lane (fail_o 0, any_o 0) for the
// generated bits, exactly lane i (and any_o) for check bit i flipped, and exactly lane i for
// each single data bit of lane i flipped. Combinational cells: inputs applied, outputs read
// after 1 ns.
module tb;
  import ori_model_axi5_dpi_pkg::*;

  localparam int unsigned NumW = 4;
  localparam int unsigned Widths[NumW] = '{32, 64, 128, 36};
  localparam int unsigned MaxW = 128;
  localparam int unsigned MaxB = MaxW / 8;

  logic [MaxW-1:0] data;  // generator input, all widths
  logic [MaxW-1:0] cdata;  // checker data input
  logic [MaxB-1:0] cchk[NumW];  // checker check-bit input, per width
  logic [MaxB-1:0] gen[NumW];  // generator output, per width
  logic [MaxB-1:0] fail[NumW];
  logic any[NumW];

  for (genvar g = 0; g < NumW; g++) begin : g_w
    localparam int unsigned W = Widths[g];
    localparam int unsigned B = (W + 7) / 8;
    logic [B-1:0] chk;
    logic [B-1:0] f;
    ori_byte_parity_gen #(
        .Width(W)
    ) u_gen (
        .data_i(data[W-1:0]),
        .chk_o (chk)
    );
    ori_byte_parity_chk #(
        .Width(W)
    ) u_chk (
        .data_i(cdata[W-1:0]),
        .chk_i (cchk[g][B-1:0]),
        .fail_o(f),
        .any_o (any[g])
    );
    assign gen[g]  = MaxB'(chk);
    assign fail[g] = MaxB'(f);
  end

  int unsigned errors = 0;
  int unsigned n_vec = 0;
  int unsigned flips      [NumW];

  function automatic int unsigned bytes_of(int unsigned g);
    return (Widths[g] + 7) / 8;
  endfunction

  // The model's check bits of the low w bits of d.
  function automatic bit [MaxB-1:0] model_chk(bit [MaxW-1:0] d, int unsigned w);
    bit          [MaxB-1:0] c;
    int unsigned            n;
    d      = d & ((MaxW'(1) << w) - 1);
    n      = (w + 7) / 8;
    c      = '0;
    c[7:0] = 8'(ori_model_axi5_chk(longint'(d[63:0]), (n >= 8) ? 8 : int'(n)));
    if (n > 8) c[15:8] = 8'(ori_model_axi5_chk(longint'(d[127:64]), int'(n - 8)));
    return c;
  endfunction

  function automatic void mismatch(string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endfunction

  // The checker of width g on data cdata with check bits c: expects exactly lanes exp.
  task automatic expect_fail(int unsigned g, bit [MaxB-1:0] c, bit [MaxB-1:0] exp, string what);
    cchk[g] = c;
    #1ns;
    if (fail[g] != exp || any[g] != (exp != '0))
      mismatch($sformatf(
               "width %0d, %s: fail 0x%04h any %0d, expected 0x%04h",
               Widths[g],
               what,
               fail[g],
               any[g],
               exp
               ));
  endtask

  task automatic check_word(bit [MaxW-1:0] d, int unsigned lane);
    bit [MaxB-1:0] c;
    data  = d;
    cdata = d;
    #1ns;
    n_vec++;
    for (int unsigned g = 0; g < NumW; g++) begin
      c = model_chk(d, Widths[g]);
      if (gen[g] != c)
        mismatch($sformatf(
                 "width %0d, data 0x%032h: check bits 0x%04h, model 0x%04h", Widths[g], d, gen[g], c
                 ));
      expect_fail(g, c, '0, "generated bits");
      for (int unsigned i = 0; i < bytes_of(g); i++)
      expect_fail(g, c ^ (MaxB'(1) << i), MaxB'(1) << i, $sformatf("check bit %0d flipped", i));
    end
    // Every data bit of the lane under test flipped, check bits as generated.
    for (int unsigned b = 0; b < 8; b++) begin
      cdata = d ^ (MaxW'(1) << (8 * lane + b));
      for (int unsigned g = 0; g < NumW; g++) begin
        if (8 * lane + b >= Widths[g]) continue;
        expect_fail(g, model_chk(d, Widths[g]), MaxB'(1) << lane, $sformatf(
                    "data bit %0d of lane %0d flipped", b, lane));
        flips[g]++;
      end
    end
  endtask

  initial begin
    bit [MaxW-1:0] d;
    foreach (flips[g]) flips[g] = 0;
    for (int unsigned lane = 0; lane < MaxB; lane++) begin
      for (int unsigned v = 0; v < 256; v++) begin
        d            = {$urandom(), $urandom(), $urandom(), $urandom()};
        d[8*lane+:8] = 8'(v);
        check_word(d, lane);
      end
    end
    for (int unsigned n = 0; n < 20000; n++) begin
      d = {$urandom(), $urandom(), $urandom(), $urandom()};
      check_word(d, n % MaxB);
    end
    for (int unsigned g = 0; g < NumW; g++) begin
      $display("RESULT axi5_parity_cells_width_%0d %0d data-bit flips detected", Widths[g],
               flips[g]);
    end
    $display("RESULT axi5_parity_cells_words %0d", n_vec);
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(100ms);
endmodule
