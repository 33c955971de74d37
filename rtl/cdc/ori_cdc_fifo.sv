// ori_cdc_fifo: asynchronous FIFO between two unrelated clocks, Depth entries of data_t in flops
// (Depth a power of two, at least 8). Pointers have log2(Depth) + 1 bits, binary and gray, each
// registered in its own domain; only the registered gray pointers cross, one ori_sync per bit.
// Write side: an entry is written when wr_valid_i and wr_ready_o are high. wr_ready_o is a
// register (not full), low while the write side is in reset; a read frees an entry for the
// writer after the read pointer has crossed (two write-clock edges) and the full flag has been
// registered (one more).
// Read side: rd_valid_o is a register (not empty) and rd_data_o the entry at the read pointer,
// read through a multiplexer from the write-domain storage; the entry leaves when rd_ready_i is
// high. rd_valid_o never falls without a read, and rd_data_o is stable while it is high.
// Latency: a write at a write-clock edge raises rd_valid_o at the third read-clock edge after
// it, the fourth when the first synchronizer flop resolves late.
// Throughput: one entry per cycle of the slower clock while neither side stalls.
// Resets: wr_rst_ni and rd_rst_ni reset their own side; both are asserted together (before the
// next edge of either clock) and each is released in its own domain. A reset of one side alone
// is not supported and is asserted against.
`include "ori_assert.svh"

module ori_cdc_fifo #(
    parameter int unsigned Depth  = 8,
    parameter type         data_t = logic [7:0]
) (
    // Write side
    input  logic  wr_clk_i,
    input  logic  wr_rst_ni,
    input  logic  wr_valid_i,
    output logic  wr_ready_o,  // not full
    input  data_t wr_data_i,
    // Read side
    input  logic  rd_clk_i,
    input  logic  rd_rst_ni,
    output logic  rd_valid_o,  // not empty
    input  logic  rd_ready_i,
    output data_t rd_data_o
);

  localparam int unsigned MinDepth = 8;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned FullMaskW = 2;  // top pointer bits inverted in the full compare
  localparam logic [PtrW-1:0] DepthPtr = PtrW'(Depth);

  `ORI_ASSERT_INIT(DepthAtLeastMin, Depth >= MinDepth)
  `ORI_ASSERT_INIT(DepthPowerOfTwo, (Depth & (Depth - 1)) == 0)

  function automatic logic [PtrW-1:0] bin2gray(input logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Used by the assertions only.
  function automatic logic [PtrW-1:0] gray2bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Write domain
  logic             push;
  logic  [PtrW-1:0] wr_bin_d;
  logic  [PtrW-1:0] wr_bin_q;
  logic  [PtrW-1:0] wr_gray_d;
  logic  [PtrW-1:0] wr_gray_q;
  logic  [PtrW-1:0] rd_gray_sync;  // read pointer, synchronized into the write domain
  logic  [PtrW-1:0] full_gray;  // write pointer value that means full
  logic             wr_full_d;
  logic             wr_full_q;
  data_t            mem_q                                                             [Depth];
  // Read domain
  logic             pop;
  logic  [PtrW-1:0] rd_bin_d;
  logic  [PtrW-1:0] rd_bin_q;
  logic  [PtrW-1:0] rd_gray_d;
  logic  [PtrW-1:0] rd_gray_q;
  logic  [PtrW-1:0] wr_gray_sync;  // write pointer, synchronized into the read domain
  logic             rd_valid_d;
  logic             rd_valid_q;

  // ------------------------------------------------------------------------------------------
  // Write domain: pointer, full flag, storage
  // ------------------------------------------------------------------------------------------
  assign push       = wr_valid_i && !wr_full_q;
  assign wr_ready_o = !wr_full_q;

  always_comb begin : wr_ptr_next
    wr_bin_d  = wr_bin_q + PtrW'(push);
    wr_gray_d = bin2gray(wr_bin_d);
  end

  // Full when the next write pointer is Depth ahead of the synchronized read pointer: in gray
  // code, equal except for the two top bits. The synchronized read pointer lags the true one,
  // so the flag may stay high for a cycle after a read has freed an entry, never the reverse.
  always_comb begin : wr_full_next
    full_gray = {~rd_gray_sync[PtrW-1-:FullMaskW], rd_gray_sync[PtrW-FullMaskW-1:0]};
    wr_full_d = (wr_gray_d == full_gray);
  end

  // The full flag resets high: no write is taken while the write side is in reset, and
  // wr_ready_o rises at the first write-clock edge after the reset is released.
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin : wr_ctrl_reg
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      wr_full_q <= 1'b1;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_gray_d;
      wr_full_q <= wr_full_d;
    end
  end

  // Storage, no reset. An entry is read only after its write pointer has crossed, at least
  // two read-clock edges after the write, so the read multiplexer sees settled data.
  always_ff @(posedge wr_clk_i) begin : mem_reg
    if (push) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= wr_data_i;
    end
  end

  // Read pointer into the write domain, one synchronizer per gray bit.
  for (genvar b = 0; b < PtrW; b++) begin : g_rd_ptr_sync
    ori_sync #(
        .Stages    (SyncStages),
        .ResetValue(1'b0)
    ) u_sync (
        .clk_i (wr_clk_i),
        .rst_ni(wr_rst_ni),
        .d_i   (rd_gray_q[b]),
        .q_o   (rd_gray_sync[b])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Read domain: pointer, valid flag, read multiplexer
  // ------------------------------------------------------------------------------------------
  assign pop        = rd_valid_q && rd_ready_i;
  assign rd_valid_o = rd_valid_q;
  assign rd_data_o  = mem_q[rd_bin_q[AddrW-1:0]];

  always_comb begin : rd_ptr_next
    rd_bin_d  = rd_bin_q + PtrW'(pop);
    rd_gray_d = bin2gray(rd_bin_d);
  end

  // Not empty when the next read pointer differs from the synchronized write pointer. The
  // synchronized write pointer lags the true one, so an entry may show up a cycle late, and an
  // entry that is shown has been written.
  always_comb begin : rd_valid_next
    rd_valid_d = (rd_gray_d != wr_gray_sync);
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : rd_ctrl_reg
    if (!rd_rst_ni) begin
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_bin_q   <= rd_bin_d;
      rd_gray_q  <= rd_gray_d;
      rd_valid_q <= rd_valid_d;
    end
  end

  // Write pointer into the read domain, one synchronizer per gray bit.
  for (genvar b = 0; b < PtrW; b++) begin : g_wr_ptr_sync
    ori_sync #(
        .Stages    (SyncStages),
        .ResetValue(1'b0)
    ) u_sync (
        .clk_i (rd_clk_i),
        .rst_ni(rd_rst_ni),
        .d_i   (wr_gray_q[b]),
        .q_o   (wr_gray_sync[b])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Assertions. Occupancy is recomputed in binary from the synchronized gray pointers, apart
  // from the gray full and empty compares.
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoWriteWhenFull, push |-> (PtrW'(wr_bin_q - gray2bin(rd_gray_sync)) < DepthPtr),
              wr_clk_i, wr_rst_ni)
  `ORI_ASSERT(WrLevelInRange, PtrW'(wr_bin_q - gray2bin(rd_gray_sync)) <= DepthPtr, wr_clk_i,
              wr_rst_ni)
  `ORI_ASSERT(NoReadWhenEmpty, pop |-> (PtrW'(gray2bin(wr_gray_sync) - rd_bin_q) != '0), rd_clk_i,
              rd_rst_ni)
  `ORI_ASSERT(RdLevelInRange, PtrW'(gray2bin(wr_gray_sync) - rd_bin_q) <= DepthPtr, rd_clk_i,
              rd_rst_ni)
  // Only one bit of a crossing pointer may change per clock of its domain.
  `ORI_ASSERT(WrGrayOneBit, $countones(wr_gray_q ^ $past(wr_gray_q)) <= 1, wr_clk_i, wr_rst_ni)
  `ORI_ASSERT(RdGrayOneBit, $countones(rd_gray_q ^ $past(rd_gray_q)) <= 1, rd_clk_i, rd_rst_ni)
  `ORI_ASSERT(WrGrayMatchesBin, wr_gray_q == bin2gray(wr_bin_q), wr_clk_i, wr_rst_ni)
  `ORI_ASSERT(RdGrayMatchesBin, rd_gray_q == bin2gray(rd_bin_q), rd_clk_i, rd_rst_ni)
  // AXI-style stability of the read side: valid falls only after a read.
  `ORI_ASSERT(RdValidHeld, rd_valid_q && !rd_ready_i |=> rd_valid_q, rd_clk_i, rd_rst_ni)
  // Both sides enter reset together: the other side's reset must be asserted before the next
  // edge of this side's clock.
  `ORI_ASSERT(NoOneSidedRdReset, !$fell(rd_rst_ni), wr_clk_i, wr_rst_ni)
  `ORI_ASSERT(NoOneSidedWrReset, !$fell(wr_rst_ni), rd_clk_i, rd_rst_ni)
  `ORI_ASSERT_KNOWN(WrReadyKnown, wr_ready_o, wr_clk_i, wr_rst_ni)
  `ORI_ASSERT_KNOWN(RdValidKnown, rd_valid_o, rd_clk_i, rd_rst_ni)

endmodule
