// ori_cdc_fifo_fv: SymbiYosys harness of ori_cdc_fifo, run in multiclock mode: wr_clk_i and
// rd_clk_i are free inputs, so the two clocks have any ratio and phase, edges may coincide.
// Reset as the clock-crossing document specifies: one free asynchronous reset arst_ni asserts
// both sides together; each side is released by a flop of its own clock (synchronous release,
// either side first). The properties are stated from that document ("ori_cdc_fifo") against
// counts of the accepted writes and reads kept here, in their own domains:
//   WrGrayOneBit, RdGrayOneBit    the crossing gray pointer changes by at most one bit per
//                                 clock edge of its own domain;
//   WrGrayIsCount, RdGrayIsCount  the gray pointer decodes to the count of writes (reads);
//   WrSyncNotAhead                the write pointer seen by the read side lies between the read
//                                 pointer and the real write pointer;
//   RdSyncNotAhead                the read pointer seen by the write side lies between the
//                                 real read pointer and the write pointer less Depth;
//   OccInRange                    writes minus reads within [0, Depth];
//   NoWriteWhenFull               wr_ready_o only while fewer than Depth entries are held;
//   NoReadWhenEmpty               rd_valid_o only while an entry is held;
//   WrBinIsCount, RdBinIsCount    the binary pointer registers equal the counts;
//   WrReadyLatency                wr_ready_o is high by the third write-clock edge at which
//                                 fewer than Depth entries are held (after reset, or after
//                                 the read that freed an entry);
//   RdValidLatency                rd_valid_o is high by the third read-clock edge at which an
//                                 entry is held;
//   TrackedAData, TrackedBData, TrackedOrder: two tracked words, A and then B, written at
//                                 edges chosen by free inputs, are read with their written
//                                 data, A before B.
// The synchronizer flops are modelled as ideal flops (no metastability). Immediate assertions
// only, as Yosys read_slang takes them; ori_cdc_fifo_sva_chk states the same properties as
// concurrent assertions for simulation.
module ori_cdc_fifo_fv #(
    parameter int unsigned Depth = 8,
    parameter int unsigned DataW = 2
) (
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             arst_ni,     // asserts both sides' resets together
    input logic             wr_valid_i,
    input logic [DataW-1:0] wr_data_i,
    input logic             rd_ready_i,
    input logic             track_a_i,   // track the word written at this edge as A
    input logic             track_b_i    // track the word written at this edge as B
);

  localparam int unsigned PtrW = $clog2(Depth) + 1;
  localparam logic [PtrW-1:0] DepthPtr = PtrW'(Depth);

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_ready;
  logic             rd_valid;
  logic [DataW-1:0] rd_data;

  ori_cdc_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_dut (
      .wr_clk_i,
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i,
      .wr_ready_o(wr_ready),
      .wr_data_i,
      .rd_clk_i,
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i,
      .rd_data_o (rd_data)
  );

`ifdef FORMAL
  // Per-side reset: asserted with arst_ni, released at an edge of the side's own clock. Both
  // are in reset in the initial state.
  // The two reset flops are the harness's only registers with an initial value (the formal
  // initial state), hence the lint waiver.
  /* verilator lint_off PROCASSINIT */
  logic wr_rst_q = 1'b0;
  logic rd_rst_q = 1'b0;
  always_ff @(posedge wr_clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      wr_rst_q <= 1'b0;
    end else begin
      wr_rst_q <= 1'b1;
    end
  end
  always_ff @(posedge rd_clk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      rd_rst_q <= 1'b0;
    end else begin
      rd_rst_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */
  assign wr_rst_n = wr_rst_q;
  assign rd_rst_n = rd_rst_q;

  function automatic logic [PtrW-1:0] gray_to_bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  function automatic int unsigned ones(logic [PtrW-1:0] v);
    int unsigned n;
    n = 0;
    for (int i = 0; i < PtrW; i++) n += 32'(v[i]);
    return n;
  endfunction

  logic push;
  logic pop;
  assign push = wr_valid_i && wr_ready;
  assign pop  = rd_valid && rd_ready_i;

  // Write domain: count of accepted writes, previous gray pointer, tracked word capture.
  logic [ PtrW-1:0] wr_cnt_q;
  logic [ PtrW-1:0] wr_gray_prev_q;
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

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_cnt_q       <= '0;
      wr_gray_prev_q <= '0;
      a_taken_q      <= 1'b0;
      b_taken_q      <= 1'b0;
    end else begin
      wr_cnt_q       <= wr_cnt_q + PtrW'(push);
      wr_gray_prev_q <= u_dut.wr_gray_q;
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

  // Read domain: count of accepted reads, previous gray pointer, tracked words read.
  logic [PtrW-1:0] rd_cnt_q;
  logic [PtrW-1:0] rd_gray_prev_q;
  logic            a_read_q;
  logic            b_read_q;
  logic            read_a;
  logic            read_b;
  assign read_a = pop && a_taken_q && !a_read_q && rd_cnt_q == a_idx_q;
  assign read_b = pop && b_taken_q && !b_read_q && rd_cnt_q == b_idx_q;

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_cnt_q       <= '0;
      rd_gray_prev_q <= '0;
      a_read_q       <= 1'b0;
      b_read_q       <= 1'b0;
    end else begin
      rd_cnt_q       <= rd_cnt_q + PtrW'(pop);
      rd_gray_prev_q <= u_dut.rd_gray_q;
      if (read_a) a_read_q <= 1'b1;
      if (read_b) b_read_q <= 1'b1;
    end
  end

  // Flag latency: edges of each side's clock at which its flag still shows full (empty)
  // although the FIFO holds fewer than Depth entries (at least one). With ideal synchronizer
  // flops the specification gives the third edge after the other side's handshake.
  logic [PtrW-1:0] occ_now;
  logic [     1:0] wr_late_q;
  logic [     1:0] rd_late_q;
  assign occ_now = wr_cnt_q - rd_cnt_q;
  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_late_q <= '0;
    end else if (wr_ready || occ_now == DepthPtr) begin
      wr_late_q <= '0;
    end else if (wr_late_q != 2'd3) begin
      wr_late_q <= wr_late_q + 1'b1;
    end
  end
  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_late_q <= '0;
    end else if (rd_valid || occ_now == '0) begin
      rd_late_q <= '0;
    end else if (rd_late_q != 2'd3) begin
      rd_late_q <= rd_late_q + 1'b1;
    end
  end

  // Occupancy and the lag of each synchronized pointer behind the pointer it copies.
  logic [PtrW-1:0] occ;
  logic [PtrW-1:0] wr_sync_lag;
  logic [PtrW-1:0] rd_sync_lag;
  assign occ         = wr_cnt_q - rd_cnt_q;
  assign wr_sync_lag = wr_cnt_q - gray_to_bin(u_dut.wr_gray_sync);
  assign rd_sync_lag = rd_cnt_q - gray_to_bin(u_dut.rd_gray_sync);

  // Task ptr proves the pointer properties; task data proves the tracked words and takes
  // the pointer properties (proved by task ptr) as assumptions.
`ifdef ORI_FV_CDC_DATA
  `define ORI_FV_PTR_CHECK(name, expr) name : assume (expr);
`else
  `define ORI_FV_PTR_CHECK(name, expr) name : assert (expr);
`endif
  always_comb begin
    `ORI_FV_PTR_CHECK(WrGrayOneBit, ones(u_dut.wr_gray_q ^ wr_gray_prev_q) <= 1)
    `ORI_FV_PTR_CHECK(RdGrayOneBit, ones(u_dut.rd_gray_q ^ rd_gray_prev_q) <= 1)
    `ORI_FV_PTR_CHECK(WrGrayIsCount, gray_to_bin(u_dut.wr_gray_q) == wr_cnt_q)
    `ORI_FV_PTR_CHECK(RdGrayIsCount, gray_to_bin(u_dut.rd_gray_q) == rd_cnt_q)
    `ORI_FV_PTR_CHECK(OccInRange, occ <= DepthPtr)
    `ORI_FV_PTR_CHECK(WrSyncNotAhead, wr_sync_lag <= occ)
    `ORI_FV_PTR_CHECK(RdSyncNotAhead, rd_sync_lag <= DepthPtr - occ)
    `ORI_FV_PTR_CHECK(NoWriteWhenFull, !wr_ready || occ < DepthPtr)
    `ORI_FV_PTR_CHECK(NoReadWhenEmpty, !rd_valid || occ != '0)
    `ORI_FV_PTR_CHECK(WrBinIsCount, u_dut.wr_bin_q == wr_cnt_q)
    `ORI_FV_PTR_CHECK(RdBinIsCount, u_dut.rd_bin_q == rd_cnt_q)
    `ORI_FV_PTR_CHECK(WrReadyLatency, !(wr_late_q == 2'd3 && !wr_ready))
    `ORI_FV_PTR_CHECK(RdValidLatency, !(rd_late_q == 2'd3 && !rd_valid))
  end
  `undef ORI_FV_PTR_CHECK

`ifndef ORI_FV_CDC_DATA
  // Task ptr does not check data.
  logic unused_data;
  assign unused_data = ^{rd_data, a_data_q, b_data_q};
`else
  // While a tracked word is held it lies between the read and write counts and its storage
  // entry keeps the written value (lemmas that make the data properties inductive).
  logic [PtrW-1:0] a_ahead;
  logic [PtrW-1:0] b_ahead;
  assign a_ahead = a_idx_q - rd_cnt_q;
  assign b_ahead = b_idx_q - rd_cnt_q;
  always_comb begin
    TrackedFlags :
    assert ((!b_taken_q || a_taken_q) && (!a_read_q || a_taken_q)
        && (!b_read_q || (b_taken_q && a_read_q)));
    if (a_taken_q && !a_read_q) begin
      TrackedAInside : assert (a_ahead < occ);
      TrackedAStored : assert (u_dut.mem_q[a_idx_q[PtrW-2:0]] == a_data_q);
    end
    if (b_taken_q && !b_read_q) begin
      TrackedBInside : assert (b_ahead < occ);
      TrackedBStored : assert (u_dut.mem_q[b_idx_q[PtrW-2:0]] == b_data_q);
      TrackedBAfterA : assert (a_read_q || a_ahead < b_ahead);
    end
    if (read_a) begin
      TrackedAData : assert (rd_data == a_data_q);
    end
    if (read_b) begin
      TrackedBData : assert (rd_data == b_data_q);
      TrackedOrder : assert (a_read_q);
    end
  end
`endif
`endif

endmodule
