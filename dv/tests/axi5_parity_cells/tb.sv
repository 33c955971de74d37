// tb (axi5_parity_cells): the AXI5 data-check and address-check generators and checkers as the
// AXI network interface specification builds them ("AXI5 poison and data check": one
// ori_parity cell per byte, check bit chk[i] = ~^byte[i], a lane fails when its check bit
// differs), against the reference model's check bits (ori_model_axi5_dpi_pkg), for every byte
// lane of the widest data word (16 lanes, 128 bits, which holds the 4 and 8 lanes of the
// shipped 32- and 64-bit data) and of a 64-bit address (8 bytes, with the 4 of a 32-bit one),
// plus a partial last address byte (AddrW 36: bits above AddrW taken as zero).
// Checks, per lane: all 256 byte values on that lane with random values on the others; the
// generated check bits equal the model's on every lane; the checker reports no lane for the
// generated bits, exactly lane i for check bit i flipped, and exactly lane i for any single data
// bit of lane i flipped (each of the 8 positions); then 20,000 random words. Combinational
// cells: inputs are applied, then outputs read after 1 ns.
module tb;
  import ori_model_axi5_dpi_pkg::*;

  localparam int unsigned Lanes = 16;
  localparam int unsigned AddrBytes = 8;
  localparam int unsigned PartW = 4;  // bits of the last byte of a 36-bit address

  logic [Lanes*8-1:0] data;
  logic [  Lanes-1:0] gen_par;  // even parity per lane from ori_parity
  logic [Lanes*8-1:0] chk_data;
  logic [  Lanes-1:0] chk_par;  // the checker's recomputed parity per lane
  logic [  PartW-1:0] part;
  logic               part_par;

  // Generator: one ori_parity per byte lane; the check bit is its complement.
  for (genvar i = 0; i < Lanes; i++) begin : g_gen
    ori_parity #(
        .Width(8)
    ) u_gen (
        .data_i  (data[8*i+:8]),
        .parity_o(gen_par[i])
    );
    ori_parity #(
        .Width(8)
    ) u_chk (
        .data_i  (chk_data[8*i+:8]),
        .parity_o(chk_par[i])
    );
  end

  // A partial last address byte, as an ori_parity of its AddrW % 8 bits.
  ori_parity #(
      .Width(PartW)
  ) u_part (
      .data_i  (part),
      .parity_o(part_par)
  );

  int unsigned errors = 0;
  int unsigned n_vec = 0;
  int unsigned lane_hits  [Lanes];

  function automatic bit [Lanes-1:0] model_chk(bit [Lanes*8-1:0] d);
    bit [Lanes-1:0] c;
    c[7:0]  = 8'(ori_model_axi5_chk(longint'(d[63:0]), 8));
    c[15:8] = 8'(ori_model_axi5_chk(longint'(d[127:64]), 8));
    return c;
  endfunction

  // Lanes the checker reports failed for check bits chk on the word in chk_data.
  function automatic bit [Lanes-1:0] failed(bit [Lanes-1:0] chk);
    return chk ^ ~chk_par;
  endfunction

  task automatic check_word(bit [Lanes*8-1:0] d, int unsigned lane);
    bit [Lanes-1:0] gen;
    bit [Lanes-1:0] exp;
    bit [Lanes-1:0] f;
    data     = d;
    chk_data = d;
    #1ns;
    gen = ~gen_par;
    exp = model_chk(d);
    n_vec++;
    if (gen != exp) begin
      errors++;
      if (errors < 20) $error("data 0x%032h: check bits 0x%04h, model 0x%04h", d, gen, exp);
    end
    // 16-bit words of the lanes of 32- and 64-bit data: the model on 4 and 8 bytes.
    if (gen[3:0] != 4'(ori_model_axi5_chk(longint'(d[31:0]), 4))) begin
      errors++;
      $error("data 0x%08h: 4-lane check bits differ from the model", d[31:0]);
    end
    f = failed(gen);
    if (f != '0) begin
      errors++;
      if (errors < 20) $error("data 0x%032h: checker fails lanes 0x%04h on good check bits", d, f);
    end
    for (int unsigned i = 0; i < Lanes; i++) begin
      f = failed(gen ^ (Lanes'(1) << i));
      if (f != (Lanes'(1) << i)) begin
        errors++;
        if (errors < 20)
          $error("data 0x%032h: check bit %0d flipped, checker fails 0x%04h", d, i, f);
      end
    end
    // Every data bit of the lane under test flipped, check bits as generated.
    for (int unsigned b = 0; b < 8; b++) begin
      chk_data = d ^ ((Lanes * 8)'(1) << (8 * lane + b));
      #1ns;
      f = failed(gen);
      if (f != (Lanes'(1) << lane)) begin
        errors++;
        if (errors < 20)
          $error("data 0x%032h: bit %0d of lane %0d flipped, checker fails 0x%04h", d, b, lane, f);
      end else begin
        lane_hits[lane]++;
      end
    end
  endtask

  initial begin
    bit [Lanes*8-1:0] d;
    bit [       63:0] a;
    foreach (lane_hits[i]) lane_hits[i] = 0;
    // Every lane: all 256 values, random elsewhere.
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned v = 0; v < 256; v++) begin
        d            = {$urandom(), $urandom(), $urandom(), $urandom()};
        d[8*lane+:8] = 8'(v);
        check_word(d, lane);
      end
    end
    // Random words
    for (int unsigned n = 0; n < 20000; n++) begin
      d = {$urandom(), $urandom(), $urandom(), $urandom()};
      check_word(d, n % Lanes);
    end
    // Address bytes: the model on 8 and 4 bytes of the address equals the generator on the
    // address's lanes (the low 8 lanes of the word).
    for (int unsigned n = 0; n < 4096; n++) begin
      a          = {$urandom(), $urandom()};
      data       = '0;
      data[63:0] = a;
      #1ns;
      if (8'(~gen_par[7:0]) != 8'(ori_model_axi5_chk(
              longint'(a), AddrBytes
          )) || 4'(~gen_par[3:0]) != 4'(ori_model_axi5_chk(
              longint'(a), 4
          ))) begin
        errors++;
        if (errors < 20) $error("address 0x%016h: check bits differ from the model", a);
      end
    end
    // A partial last address byte: its bits above AddrW as zero.
    for (int unsigned v = 0; v < (1 << PartW); v++) begin
      part = PartW'(v);
      #1ns;
      if (!part_par != (ori_model_axi5_chk(longint'(v), 1) != 0)) begin
        errors++;
        $error("partial address byte 0x%0h: check bit %0d, model %0d", v, !part_par,
               ori_model_axi5_chk(longint'(v), 1));
      end
    end
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (lane_hits[i] == 0) begin
        errors++;
        $error("lane %0d: no data-bit flip detected", i);
      end
    end
    $display("RESULT axi5_parity_cells_vectors %0d (every lane: 256 values, 8 data-bit and 16 %s",
             n_vec, "check-bit flips each)");
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(10ms);
endmodule
