// ori_cdc_fifo_sva_chk: the properties of ori_cdc_fifo_fv as concurrent assertions, for a
// simulation bench (dv/tests/formal_sva_cdc_fifo*). Same counts, latency counters and two
// tracked words (A, then B), kept in their own clock domains. Each property is checked at the
// clock of the side whose flag or pointer it constrains; occupancy at both. The pointer,
// synchronized pointer and storage inputs are observed inside the FIFO (the registers the
// clock-crossing document names). reads_a_o, reads_b_o and full_edges_o count the tracked
// words checked and the write edges seen full, so that a bench can show they were exercised.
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

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_cnt_q  <= '0;
      a_taken_q <= 1'b0;
      b_taken_q <= 1'b0;
    end else begin
      wr_cnt_q <= wr_cnt_q + PtrW'(push);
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

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_cnt_q <= '0;
      a_read_q <= 1'b0;
      b_read_q <= 1'b0;
    end else begin
      rd_cnt_q <= rd_cnt_q + PtrW'(pop);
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

  // Write-side properties.
  WrGrayOneBit :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) $countones(
      wr_gray_i ^ $past(wr_gray_i)
  ) <= 1);
  WrGrayIsCount :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) gray_to_bin(wr_gray_i) == wr_cnt_q);
  WrBinIsCount :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_bin_i == wr_cnt_q);
  WrOccInRange :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) occ <= DepthPtr);
  RdSyncNotAhead :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) rd_sync_lag <= DepthPtr - occ);
  NoWriteWhenFull :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_ready_i |-> occ < DepthPtr);
  WrReadyLatency :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) (wr_late_q == 2'd3) |-> wr_ready_i);

  // Read-side properties.
  RdGrayOneBit :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) $countones(
      rd_gray_i ^ $past(rd_gray_i)
  ) <= 1);
  RdGrayIsCount :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) gray_to_bin(rd_gray_i) == rd_cnt_q);
  RdBinIsCount :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_bin_i == rd_cnt_q);
  RdOccInRange :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) occ <= DepthPtr);
  WrSyncNotAhead :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) wr_sync_lag <= occ);
  NoReadWhenEmpty :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_valid_i |-> occ != '0);
  RdValidLatency :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) (rd_late_q == 2'd3) |-> rd_valid_i);

  // Tracked words, checked at the read clock.
  TrackedFlags :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (!b_taken_q || a_taken_q) && (!a_read_q || a_taken_q)
      && (!b_read_q || (b_taken_q && a_read_q)));
  TrackedAInside :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (a_taken_q && !a_read_q) |-> a_ahead < occ);
  TrackedAStored :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (a_taken_q && !a_read_q) |-> mem_i[a_idx_q[AddrW-1:0]] == a_data_q);
  TrackedBInside :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (b_taken_q && !b_read_q) |-> b_ahead < occ);
  TrackedBStored :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (b_taken_q && !b_read_q) |-> mem_i[b_idx_q[AddrW-1:0]] == b_data_q);
  TrackedBAfterA :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
      (b_taken_q && !b_read_q) |-> (a_read_q || a_ahead < b_ahead));
  TrackedAData :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) read_a |-> rd_data_i == a_data_q);
  TrackedBData :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) read_b |-> rd_data_i == b_data_q);
  TrackedOrder :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) read_b |-> a_read_q);

endmodule
