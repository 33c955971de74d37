// ori_cdc_fifo_sva_chk: the properties of ori_cdc_fifo, stated once from the clock-crossing
// document ("ori_cdc_fifo") against counts of the accepted writes and reads, latency counters
// and two tracked words (A, then B) kept here in their own clock domains, for the SymbiYosys
// harness ori_cdc_fifo_fv (immediate form, every state, in reset too) and the simulation
// benches dv/tests/formal_sva_cdc_fifo* (concurrent form, each property at the clock of the
// side whose flag or pointer it constrains, disabled in that side's reset), through the macros
// of ori_fv_prop.svh:
//   WrGrayOneBit, RdGrayOneBit    the crossing gray pointer changes by at most one bit per
//                                 clock edge of its own domain;
//   WrGrayIsCount, RdGrayIsCount  the gray pointer decodes to the count of writes (reads);
//   WrSyncNotAhead                the write pointer seen by the read side lies between the read
//                                 pointer and the real write pointer;
//   RdSyncNotAhead                the read pointer seen by the write side lies between the
//                                 real read pointer and the write pointer less Depth;
//   WrOccInRange, RdOccInRange    writes minus reads within [0, Depth];
//   NoWriteWhenFull               wr_ready_o only while fewer than Depth entries are held;
//   NoReadWhenEmpty               rd_valid_o only while an entry is held;
//   WrBinIsCount, RdBinIsCount    the binary pointer registers equal the counts;
//   WrReadyLatency                wr_ready_o is high by the third write-clock edge at which
//                                 fewer than Depth entries are held (after reset, or after
//                                 the read that freed an entry);
//   RdValidLatency                rd_valid_o is high by the third read-clock edge at which an
//                                 entry is held;
//   TrackedFlags, TrackedAInside, TrackedAStored, TrackedBInside, TrackedBStored,
//   TrackedBAfterA                while a tracked word is held it lies between the read and
//                                 write counts and its storage entry keeps the written value;
//   TrackedAData, TrackedBData, TrackedOrder: the tracked words are read with their written
//                                 data, A before B.
// The formal harness proves the pointer properties in task ptr and takes them as assumptions
// in task data (ORI_FV_CDC_DATA), which proves the tracked-word properties. The pointer,
// synchronized pointer and storage inputs are observed inside the FIFO (the registers the
// clock-crossing document names). reads_a_o, reads_b_o and full_edges_o (simulation only)
// count the tracked words checked and the write edges seen full, so that a bench can show
// they were exercised.
`include "ori_fv_prop.svh"

`ifdef ORI_FV_CDC_DATA
`define ORI_FV_CDC_PTR(name, clk, en, expr) `ORI_FV_ASSUME(name, clk, en, expr)
`else
`define ORI_FV_CDC_PTR(name, clk, en, expr) `ORI_FV_ASSERT(name, clk, en, expr)
`endif
`ifdef FORMAL
`ifndef ORI_FV_CDC_DATA
`define ORI_FV_CDC_DATA_PROP(name, clk, en, expr)
`endif
`endif
`ifndef ORI_FV_CDC_DATA_PROP
`define ORI_FV_CDC_DATA_PROP(name, clk, en, expr) `ORI_FV_ASSERT(name, clk, en, expr)
`endif

module ori_cdc_fifo_sva_chk #(
    parameter  int unsigned Depth = 8,
    parameter  int unsigned DataW = 8,
    // Derived width, not set by the instance.
    localparam int unsigned PtrW  = $clog2(Depth) + 1
) (
    // Write side
    input  logic                    wr_clk_i,
    input  logic                    wr_rst_ni,
    input  logic                    wr_valid_i,
    input  logic                    wr_ready_i,
    input  logic        [DataW-1:0] wr_data_i,
    // Read side
    input  logic                    rd_clk_i,
    input  logic                    rd_rst_ni,
    input  logic                    rd_valid_i,
    input  logic                    rd_ready_i,
    input  logic        [DataW-1:0] rd_data_i,
    // Observed inside the FIFO
    input  logic        [ PtrW-1:0] wr_bin_i,
    input  logic        [ PtrW-1:0] wr_gray_i,
    input  logic        [ PtrW-1:0] rd_bin_i,
    input  logic        [ PtrW-1:0] rd_gray_i,
    input  logic        [ PtrW-1:0] wr_gray_sync_i,
    input  logic        [ PtrW-1:0] rd_gray_sync_i,
    input  logic        [DataW-1:0] mem_i         [Depth],
    // Tracked word selection (write side)
    input  logic                    track_a_i,
    input  logic                    track_b_i,
    // Statistics
    output int unsigned             reads_a_o,
    output int unsigned             reads_b_o,
    output int unsigned             full_edges_o
);

  localparam int unsigned AddrW = PtrW - 1;
  localparam logic [PtrW-1:0] DepthPtr = PtrW'(Depth);

  function automatic int unsigned ones(logic [PtrW-1:0] v);
    int unsigned n;
    n = 0;
    for (int i = 0; i < PtrW; i++) n += 32'(v[i]);
    return n;
  endfunction

  function automatic logic [PtrW-1:0] gray_to_bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  logic push;
  logic pop;
  assign push = wr_valid_i && wr_ready_i;
  assign pop  = rd_valid_i && rd_ready_i;

  // Write domain.
  logic [ PtrW-1:0] wr_cnt_q;
  logic             a_taken_q;
  logic             b_taken_q;
  logic [ PtrW-1:0] a_idx_q;
  logic [ PtrW-1:0] b_idx_q;
  logic [DataW-1:0] a_data_q;
  logic [DataW-1:0] b_data_q;
  logic             take_a;
  logic             take_b;
  assign take_a = push && track_a_i && !a_taken_q;
  assign take_b = push && track_b_i && a_taken_q && !b_taken_q;

  logic [PtrW-1:0] wr_gray_prev_q;
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_cnt_q       <= '0;
      wr_gray_prev_q <= '0;
      a_taken_q      <= 1'b0;
      b_taken_q      <= 1'b0;
    end else begin
      wr_cnt_q       <= wr_cnt_q + PtrW'(push);
      wr_gray_prev_q <= wr_gray_i;
      if (take_a) a_taken_q <= 1'b1;
      if (take_b) b_taken_q <= 1'b1;
    end
  end
  always_ff @(posedge wr_clk_i) begin
    if (take_a) begin
      a_idx_q  <= wr_cnt_q;
      a_data_q <= wr_data_i;
    end
    if (take_b) begin
      b_idx_q  <= wr_cnt_q;
      b_data_q <= wr_data_i;
    end
  end

  // Read domain.
  logic [PtrW-1:0] rd_cnt_q;
  logic            a_read_q;
  logic            b_read_q;
  logic            read_a;
  logic            read_b;
  assign read_a = pop && a_taken_q && !a_read_q && rd_cnt_q == a_idx_q;
  assign read_b = pop && b_taken_q && !b_read_q && rd_cnt_q == b_idx_q;

  logic [PtrW-1:0] rd_gray_prev_q;
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_cnt_q       <= '0;
      rd_gray_prev_q <= '0;
      a_read_q       <= 1'b0;
      b_read_q       <= 1'b0;
    end else begin
      rd_cnt_q       <= rd_cnt_q + PtrW'(pop);
      rd_gray_prev_q <= rd_gray_i;
      if (read_a) a_read_q <= 1'b1;
      if (read_b) b_read_q <= 1'b1;
    end
  end

  logic [PtrW-1:0] occ;
  logic [PtrW-1:0] wr_sync_lag;
  logic [PtrW-1:0] rd_sync_lag;
  logic [PtrW-1:0] a_ahead;
  logic [PtrW-1:0] b_ahead;
  assign occ         = wr_cnt_q - rd_cnt_q;
  assign wr_sync_lag = wr_cnt_q - gray_to_bin(wr_gray_sync_i);
  assign rd_sync_lag = rd_cnt_q - gray_to_bin(rd_gray_sync_i);
  assign a_ahead     = a_idx_q - rd_cnt_q;
  assign b_ahead     = b_idx_q - rd_cnt_q;

  // Flag latency counters.
  logic [1:0] wr_late_q;
  logic [1:0] rd_late_q;
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_late_q <= '0;
    end else if (wr_ready_i || occ == DepthPtr) begin
      wr_late_q <= '0;
    end else if (wr_late_q != 2'd3) begin
      wr_late_q <= wr_late_q + 1'b1;
    end
  end
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_late_q <= '0;
    end else if (rd_valid_i || occ == '0) begin
      rd_late_q <= '0;
    end else if (rd_late_q != 2'd3) begin
      rd_late_q <= rd_late_q + 1'b1;
    end
  end

`ifndef FORMAL
  // Statistics only: start at zero and are never reset, so they span the whole run.
  int unsigned reads_a_q;
  int unsigned reads_b_q;
  int unsigned full_edges_q;
  initial begin
    reads_a_q    = 0;
    reads_b_q    = 0;
    full_edges_q = 0;
  end
  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && read_a) reads_a_q <= reads_a_q + 1;
    if (rd_rst_ni && read_b) reads_b_q <= reads_b_q + 1;
  end
  always @(posedge wr_clk_i) begin
    if (wr_rst_ni && occ == DepthPtr) full_edges_q <= full_edges_q + 1;
  end
  assign reads_a_o    = reads_a_q;
  assign reads_b_o    = reads_b_q;
  assign full_edges_o = full_edges_q;
`else
  assign reads_a_o    = 0;
  assign reads_b_o    = 0;
  assign full_edges_o = 0;
`endif

  // Where the properties are checked: formal, every state; simulation, out of reset.
  logic wr_en;
  logic rd_en;
`ifdef FORMAL
  assign wr_en = 1'b1;
  assign rd_en = 1'b1;
`else
  assign wr_en = wr_rst_ni;
  assign rd_en = rd_rst_ni;
`endif

  // Write-side properties.
  `ORI_FV_CDC_PTR(WrGrayOneBit, wr_clk_i, wr_en, ones(wr_gray_i ^ wr_gray_prev_q) <= 1)
  `ORI_FV_CDC_PTR(WrGrayIsCount, wr_clk_i, wr_en, gray_to_bin(wr_gray_i) == wr_cnt_q)
  `ORI_FV_CDC_PTR(WrBinIsCount, wr_clk_i, wr_en, wr_bin_i == wr_cnt_q)
  `ORI_FV_CDC_PTR(WrOccInRange, wr_clk_i, wr_en, occ <= DepthPtr)
  `ORI_FV_CDC_PTR(RdSyncNotAhead, wr_clk_i, wr_en, rd_sync_lag <= DepthPtr - occ)
  `ORI_FV_CDC_PTR(NoWriteWhenFull, wr_clk_i, wr_en, !wr_ready_i || occ < DepthPtr)
  `ORI_FV_CDC_PTR(WrReadyLatency, wr_clk_i, wr_en, wr_late_q != 2'd3 || wr_ready_i)

  // Read-side properties.
  `ORI_FV_CDC_PTR(RdGrayOneBit, rd_clk_i, rd_en, ones(rd_gray_i ^ rd_gray_prev_q) <= 1)
  `ORI_FV_CDC_PTR(RdGrayIsCount, rd_clk_i, rd_en, gray_to_bin(rd_gray_i) == rd_cnt_q)
  `ORI_FV_CDC_PTR(RdBinIsCount, rd_clk_i, rd_en, rd_bin_i == rd_cnt_q)
  `ORI_FV_CDC_PTR(RdOccInRange, rd_clk_i, rd_en, occ <= DepthPtr)
  `ORI_FV_CDC_PTR(WrSyncNotAhead, rd_clk_i, rd_en, wr_sync_lag <= occ)
  `ORI_FV_CDC_PTR(NoReadWhenEmpty, rd_clk_i, rd_en, !rd_valid_i || occ != '0)
  `ORI_FV_CDC_PTR(RdValidLatency, rd_clk_i, rd_en, rd_late_q != 2'd3 || rd_valid_i)

  // Tracked words, checked at the read clock.
  logic tracked_flags_ok;
  assign tracked_flags_ok = (!b_taken_q || a_taken_q) && (!a_read_q || a_taken_q) &&
      (!b_read_q || (b_taken_q && a_read_q));
  `ORI_FV_CDC_DATA_PROP(TrackedFlags, rd_clk_i, rd_en, tracked_flags_ok)
  `ORI_FV_CDC_DATA_PROP(TrackedAInside, rd_clk_i, rd_en, !(a_taken_q && !a_read_q) || a_ahead < occ)
  `ORI_FV_CDC_DATA_PROP(TrackedAStored, rd_clk_i, rd_en,
                        !(a_taken_q && !a_read_q) || mem_i[a_idx_q[AddrW-1:0]] == a_data_q)
  `ORI_FV_CDC_DATA_PROP(TrackedBInside, rd_clk_i, rd_en, !(b_taken_q && !b_read_q) || b_ahead < occ)
  `ORI_FV_CDC_DATA_PROP(TrackedBStored, rd_clk_i, rd_en,
                        !(b_taken_q && !b_read_q) || mem_i[b_idx_q[AddrW-1:0]] == b_data_q)
  `ORI_FV_CDC_DATA_PROP(TrackedBAfterA, rd_clk_i, rd_en,
                        !(b_taken_q && !b_read_q) || a_read_q || a_ahead < b_ahead)
  `ORI_FV_CDC_DATA_PROP(TrackedAData, rd_clk_i, rd_en, !read_a || rd_data_i == a_data_q)
  `ORI_FV_CDC_DATA_PROP(TrackedBData, rd_clk_i, rd_en, !read_b || rd_data_i == b_data_q)
  `ORI_FV_CDC_DATA_PROP(TrackedOrder, rd_clk_i, rd_en, !read_b || a_read_q)

  `undef ORI_FV_CDC_PTR
  `undef ORI_FV_CDC_DATA_PROP

endmodule
