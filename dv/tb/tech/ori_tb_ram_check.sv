// ori_tb_ram_check: random check of one ori_tech_ram_1p and one ori_tech_ram_2p of the same
// Width, Depth and Lanes against a reference array kept here. Inputs are driven after the
// falling edge; first every word is written (all lanes), then NumCycles cycles of random
// accesses with random lane enables. The 2p never reads the word written in the same cycle
// (its contract). Each cycle, both read outputs are compared with the word of their last read,
// so holding through idle and write cycles is checked too. done_o rises at the end; errors_o
// counts mismatches.
`include "ori_assert.svh"

module ori_tb_ram_check #(
    parameter int unsigned Width     = 64,
    parameter int unsigned Depth     = 128,
    parameter int unsigned Lanes     = 1,
    parameter int unsigned NumCycles = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned LaneW = Width / Lanes;

  logic             p1_req;
  logic             p1_we;
  logic [AddrW-1:0] p1_addr;
  logic [Width-1:0] p1_wdata;
  logic [Lanes-1:0] p1_be;
  logic [Width-1:0] p1_rdata;
  logic             p2_wr_en;
  logic [AddrW-1:0] p2_wr_addr;
  logic [Width-1:0] p2_wr_data;
  logic [Lanes-1:0] p2_wr_be;
  logic             p2_rd_en;
  logic [AddrW-1:0] p2_rd_addr;
  logic [Width-1:0] p2_rd_data;

  ori_tech_ram_1p #(
      .Width(Width),
      .Depth(Depth),
      .Lanes(Lanes)
  ) u_ram_1p (
      .clk_i  (clk_i),
      .req_i  (p1_req),
      .we_i   (p1_we),
      .addr_i (p1_addr),
      .wdata_i(p1_wdata),
      .be_i   (p1_be),
      .rdata_o(p1_rdata)
  );

  ori_tech_ram_2p #(
      .Width(Width),
      .Depth(Depth),
      .Lanes(Lanes)
  ) u_ram_2p (
      .clk_i    (clk_i),
      .wr_en_i  (p2_wr_en),
      .wr_addr_i(p2_wr_addr),
      .wr_data_i(p2_wr_data),
      .wr_be_i  (p2_wr_be),
      .rd_en_i  (p2_rd_en),
      .rd_addr_i(p2_rd_addr),
      .rd_data_o(p2_rd_data)
  );

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    for (int unsigned b = 0; b < Width; b += 32) begin
      w = (w << 32) | Width'($urandom());
    end
    return w;
  endfunction

  function automatic logic [Width-1:0] merge(logic [Width-1:0] old_word, logic [Width-1:0] new_word,
                                             logic [Lanes-1:0] be);
    logic [Width-1:0] w;
    w = old_word;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (be[l]) w[l*LaneW+:LaneW] = new_word[l*LaneW+:LaneW];
    end
    return w;
  endfunction

  initial begin : stimulus
    logic [Width-1:0] ref1  [Depth];
    logic [Width-1:0] ref2  [Depth];
    logic [Width-1:0] exp1;
    logic [Width-1:0] exp2;
    bit               have1;
    bit               have2;
    errors_o   = 0;
    done_o     = 1'b0;
    have1      = 1'b0;
    have2      = 1'b0;
    p1_req     = 1'b0;
    p1_we      = 1'b0;
    p1_addr    = '0;
    p1_wdata   = '0;
    p1_be      = '1;
    p2_wr_en   = 1'b0;
    p2_wr_addr = '0;
    p2_wr_data = '0;
    p2_wr_be   = '1;
    p2_rd_en   = 1'b0;
    p2_rd_addr = '0;
    for (int unsigned c = 0; c < Depth + NumCycles; c++) begin
      @(negedge clk_i);
      // Outputs of the previous edge against the word of the last read.
      if (have1 && (p1_rdata !== exp1)) begin
        errors_o++;
        if (errors_o < 10)
          $error("ram_1p %0dx%0d: read %h, expected %h", Depth, Width, p1_rdata, exp1);
      end
      if (have2 && (p2_rd_data !== exp2)) begin
        errors_o++;
        if (errors_o < 10)
          $error("ram_2p %0dx%0d: read %h, expected %h", Depth, Width, p2_rd_data, exp2);
      end
      if (c < Depth) begin
        p1_req     = 1'b1;
        p1_we      = 1'b1;
        p1_addr    = AddrW'(c);
        p1_wdata   = rand_word();
        p1_be      = '1;
        p2_wr_en   = 1'b1;
        p2_wr_addr = AddrW'(c);
        p2_wr_data = rand_word();
        p2_wr_be   = '1;
        p2_rd_en   = 1'b0;
      end else begin
        p1_req     = ($urandom_range(3) != 0);
        p1_we      = $urandom_range(1) != 0;
        p1_addr    = AddrW'($urandom_range(Depth - 1));
        p1_wdata   = rand_word();
        p1_be      = Lanes'($urandom());
        p2_wr_en   = ($urandom_range(2) != 0);
        p2_wr_addr = AddrW'($urandom_range(Depth - 1));
        p2_wr_data = rand_word();
        p2_wr_be   = Lanes'($urandom());
        p2_rd_en   = ($urandom_range(2) != 0);
        p2_rd_addr = AddrW'($urandom_range(Depth - 1));
        if (p2_wr_en && p2_rd_en && (p2_rd_addr == p2_wr_addr)) begin
          p2_rd_addr = AddrW'((int'(p2_rd_addr) + 1) % Depth);
        end
      end
      // Expected values at the coming edge (reads see the words before its writes).
      if (p1_req && !p1_we) begin
        exp1  = ref1[p1_addr];
        have1 = 1'b1;
      end
      if (p1_req && p1_we) ref1[p1_addr] = merge(ref1[p1_addr], p1_wdata, p1_be);
      if (p2_rd_en) begin
        exp2  = ref2[p2_rd_addr];
        have2 = 1'b1;
      end
      if (p2_wr_en) ref2[p2_wr_addr] = merge(ref2[p2_wr_addr], p2_wr_data, p2_wr_be);
    end
    done_o = 1'b1;
  end

endmodule
