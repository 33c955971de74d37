// ori_axi_checker: AXI4 protocol checker, concurrent SVA, for any AXI port (instantiate it on
// the port's signals or bind it into the module that owns them). Checks:
//   handshakes: on each of AW, W, B, AR, R a valid is held until ready, with stable payload;
//   W: WLAST exactly on beat len + 1 of the burst of its AW (beats attributed to AWs in order;
//      beats ahead of their AW are counted and checked when the AW arrives);
//   burst legality (CheckBurst): AxLEN at most MaxLen, WRAP of 2, 4, 8 or 16 beats with a
//      size-aligned start, AxSIZE within the bus, no INCR crossing 4 KiB, no reserved type;
//   responses: a B only for an ID with an accepted AW and a complete W burst not yet answered;
//      an R beat only for an ID with an accepted AR; RLAST exactly on beat len + 1 of the
//      oldest outstanding AR of its ID.
// Lite = 1 skips the burst and WLAST rules (AXI4-Lite has single beats and no AxLEN).
// CheckBurst = 0 and CheckWlast = 0 turn off the burst and WLAST rules, for ports that are sent
// illegal bursts or misplaced WLASTs on purpose.
// At most MaxOutPerId reads per ID are tracked; more is reported as a checker overflow.
// Bookkeeping is sampled at the rising edge; all properties are disabled in reset.
// The checks that index the per-ID tables or the WLAST FIFOs (WLAST placement, response IDs,
// RLAST, read tracking bound) are evaluated at the rising edge into a flop and asserted from it
// at the next edge, so they report one cycle after the offending handshake.
`include "ori_assert.svh"

// A check evaluated at the previous rising edge (fail_q, captured only out of reset and never
// reset, so that a failure in the last cycle before a reset is still reported). A concurrent
// assertion keeps a sampled copy of every variable it reads, for these checks whole tables
// (4,096 bits of write counters per port at IdW = 8), copied at every clock edge.
`define ORI_AXI_CHK_LATE(name, fail_q)                                                  \
  name: assert property (@(posedge clk_i) !(fail_q))                                    \
    else $error("%m: assertion %s failed", `"name`");

module ori_axi_checker #(
    parameter int unsigned AddrW       = 32,
    parameter int unsigned DataW       = 64,
    parameter int unsigned IdW         = 8,
    parameter int unsigned UserW       = 1,
    parameter bit          Lite        = 1'b0,
    parameter bit          CheckBurst  = 1'b1,
    parameter bit          CheckWlast  = 1'b1,
    parameter int unsigned MaxLen      = 255,
    parameter int unsigned MaxOutPerId = 16,
    parameter int unsigned MaxWAhead   = 64
) (
    input logic               clk_i,
    input logic               rst_ni,
    // Write address
    input logic               aw_valid,
    input logic               aw_ready,
    input logic [    IdW-1:0] aw_id,
    input logic [  AddrW-1:0] aw_addr,
    input logic [        7:0] aw_len,
    input logic [        2:0] aw_size,
    input logic [        1:0] aw_burst,
    input logic [        3:0] aw_cache,
    input logic [        2:0] aw_prot,
    input logic [  UserW-1:0] aw_user,
    // Write data
    input logic               w_valid,
    input logic               w_ready,
    input logic [  DataW-1:0] w_data,
    input logic [DataW/8-1:0] w_strb,
    input logic               w_last,
    input logic [  UserW-1:0] w_user,
    // Write response
    input logic               b_valid,
    input logic               b_ready,
    input logic [    IdW-1:0] b_id,
    input logic [        1:0] b_resp,
    input logic [  UserW-1:0] b_user,
    // Read address
    input logic               ar_valid,
    input logic               ar_ready,
    input logic [    IdW-1:0] ar_id,
    input logic [  AddrW-1:0] ar_addr,
    input logic [        7:0] ar_len,
    input logic [        2:0] ar_size,
    input logic [        1:0] ar_burst,
    input logic [        3:0] ar_cache,
    input logic [        2:0] ar_prot,
    input logic [  UserW-1:0] ar_user,
    // Read data
    input logic               r_valid,
    input logic               r_ready,
    input logic [    IdW-1:0] r_id,
    input logic [  DataW-1:0] r_data,
    input logic [        1:0] r_resp,
    input logic               r_last,
    input logic [  UserW-1:0] r_user
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned MaxSize = $clog2(StrbW);
  localparam int unsigned CntW = 16;
  localparam int unsigned SlotW = $clog2(MaxOutPerId);
  localparam int unsigned AheadW = $clog2(MaxWAhead);

  `ORI_ASSERT_INIT(check_data_w, (DataW >= 8) && ((DataW & (DataW - 1)) == 0))
  `ORI_ASSERT_INIT(check_id_w, (IdW >= 1) && (IdW <= 10))
  `ORI_ASSERT_INIT(check_slots, (MaxOutPerId >= 2) && ((MaxOutPerId & (MaxOutPerId - 1)) == 0))
  `ORI_ASSERT_INIT(check_ahead, (MaxWAhead >= 2) && ((MaxWAhead & (MaxWAhead - 1)) == 0))

  wire aw_hs = aw_valid && aw_ready;
  wire w_hs = w_valid && w_ready;
  wire b_hs = b_valid && b_ready;
  wire ar_hs = ar_valid && ar_ready;
  wire r_hs = r_valid && r_ready;

  // ------------------------------------------------------------------------------------------
  // Handshake stability
  // ------------------------------------------------------------------------------------------
  wire [AddrW+IdW+8+3+2+4+3+UserW-1:0] aw_payload = {
    aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_cache, aw_prot, aw_user
  };
  wire [AddrW+IdW+8+3+2+4+3+UserW-1:0] ar_payload = {
    ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_cache, ar_prot, ar_user
  };
  wire [DataW+StrbW+1+UserW-1:0] w_payload = {w_data, w_strb, w_last, w_user};
  wire [IdW+2+UserW-1:0] b_payload = {b_id, b_resp, b_user};
  wire [IdW+DataW+2+1+UserW-1:0] r_payload = {r_id, r_data, r_resp, r_last, r_user};

  `ORI_ASSERT(aw_valid_held, aw_valid && !aw_ready |=> aw_valid, clk_i, rst_ni)
  `ORI_ASSERT(aw_stable, aw_valid && !aw_ready |=> $stable(aw_payload), clk_i, rst_ni)
  `ORI_ASSERT(w_valid_held, w_valid && !w_ready |=> w_valid, clk_i, rst_ni)
  `ORI_ASSERT(w_stable, w_valid && !w_ready |=> $stable(w_payload), clk_i, rst_ni)
  `ORI_ASSERT(b_valid_held, b_valid && !b_ready |=> b_valid, clk_i, rst_ni)
  `ORI_ASSERT(b_stable, b_valid && !b_ready |=> $stable(b_payload), clk_i, rst_ni)
  `ORI_ASSERT(ar_valid_held, ar_valid && !ar_ready |=> ar_valid, clk_i, rst_ni)
  `ORI_ASSERT(ar_stable, ar_valid && !ar_ready |=> $stable(ar_payload), clk_i, rst_ni)
  `ORI_ASSERT(r_valid_held, r_valid && !r_ready |=> r_valid, clk_i, rst_ni)
  `ORI_ASSERT(r_stable, r_valid && !r_ready |=> $stable(r_payload), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(valid_known, {aw_valid, w_valid, b_valid, ar_valid, r_valid}, clk_i, rst_ni)

  // ------------------------------------------------------------------------------------------
  // Burst legality
  // ------------------------------------------------------------------------------------------
  function automatic logic burst_legal(logic [AddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst);
    logic [AddrW:0] bytes;
    logic [AddrW:0] last_byte;
    logic           ok;
    bytes     = (AddrW + 1)'(1) << size;
    last_byte = ((AddrW + 1)'(addr) & ~(bytes - 1)) + bytes * (AddrW + 1)'(len + 1) - 1;
    ok        = ((MaxLen >= 255) || (32'(len) <= MaxLen)) && (32'(size) <= MaxSize);
    ok &= (burst != 2'b11);
    if (burst == 2'b10) begin
      ok &= (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
      ok &= ((AddrW + 1)'(addr) & (bytes - 1)) == '0;
    end
    if (burst == 2'b01) ok &= ((AddrW + 1)'(addr) >> 12) == (last_byte >> 12);
    return ok;
  endfunction

  if (CheckBurst && !Lite) begin : gen_burst
    `ORI_ASSERT(aw_burst_legal, aw_valid |-> burst_legal(aw_addr, aw_len, aw_size, aw_burst), clk_i,
                rst_ni)
    `ORI_ASSERT(ar_burst_legal, ar_valid |-> burst_legal(ar_addr, ar_len, ar_size, ar_burst), clk_i,
                rst_ni)
  end

  // ------------------------------------------------------------------------------------------
  // WLAST placement. aw_len_fifo holds the lengths of accepted AWs whose burst has not started
  // or not ended; ahead_fifo holds the beat counts of W bursts that ended before their AW.
  // ------------------------------------------------------------------------------------------
  logic [     7:0] aw_len_fifo                                                        [MaxWAhead];
  logic [AheadW:0] aw_len_wr;
  logic [AheadW:0] aw_len_rd;
  logic [     8:0] ahead_fifo                                                         [MaxWAhead];
  logic [AheadW:0] ahead_wr;
  logic [AheadW:0] ahead_rd;
  logic [     8:0] w_beat_cnt;  // beats of the current burst already accepted
  logic            len_known;  // the current burst's AW has been accepted (or is now)
  logic [     7:0] cur_len;
  // Unused when CheckWlast = 0 or Lite = 1.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            w_last_ok;
  logic            aw_ahead_ok;
  logic            w_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  wire             aw_len_empty = (aw_len_wr == aw_len_rd);
  wire             ahead_empty = (ahead_wr == ahead_rd);

  always_comb begin
    len_known   = 1'b0;
    cur_len     = '0;
    w_last_ok   = 1'b1;
    aw_ahead_ok = 1'b1;
    if (!aw_len_empty) begin
      len_known = 1'b1;
      cur_len   = aw_len_fifo[aw_len_rd[AheadW-1:0]];
    end else if (aw_hs && ahead_empty) begin
      len_known = 1'b1;
      cur_len   = aw_len;
    end
    if (w_hs && len_known) w_last_ok = (w_last == (w_beat_cnt == {1'b0, cur_len}));
    if (aw_hs && !ahead_empty) aw_ahead_ok = (ahead_fifo[ahead_rd[AheadW-1:0]] == aw_len + 1);
    w_overflow = w_hs && !len_known && w_beat_cnt == 9'd256;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_len_wr  <= '0;
      aw_len_rd  <= '0;
      ahead_wr   <= '0;
      ahead_rd   <= '0;
      w_beat_cnt <= '0;
    end else begin
      // An AW either closes the oldest burst that ran ahead of it or waits for its beats.
      if (aw_hs && !ahead_empty) begin
        ahead_rd <= ahead_rd + 1;
      end else if (aw_hs && !(w_hs && w_last && aw_len_empty)) begin
        aw_len_fifo[aw_len_wr[AheadW-1:0]] <= aw_len;
        aw_len_wr                          <= aw_len_wr + 1;
      end
      if (w_hs) begin
        w_beat_cnt <= w_last ? '0 : w_beat_cnt + 1;
        if (w_last && !aw_len_empty) aw_len_rd <= aw_len_rd + 1;
        if (w_last && !len_known) begin
          ahead_fifo[ahead_wr[AheadW-1:0]] <= w_beat_cnt + 1;
          ahead_wr                         <= ahead_wr + 1;
        end
      end
    end
  end

  logic w_last_fail_q = 1'b0;
  logic w_ahead_fail_q = 1'b0;
  always_ff @(posedge clk_i) begin
    w_last_fail_q  <= rst_ni && !w_last_ok;
    w_ahead_fail_q <= rst_ni && !aw_ahead_ok;
  end

  if (!Lite && CheckWlast) begin : gen_wlast
    `ORI_AXI_CHK_LATE(w_last_on_len, w_last_fail_q)
    `ORI_AXI_CHK_LATE(w_ahead_len, w_ahead_fail_q)
    `ORI_ASSERT(w_ahead_bound, !w_overflow, clk_i, rst_ni)
  end else if (Lite && CheckWlast) begin : gen_lite_wlast
    `ORI_ASSERT(w_last_single, w_hs |-> w_last, clk_i, rst_ni)
  end

  // ------------------------------------------------------------------------------------------
  // Response IDs. Writes: per ID, accepted AWs minus B. A B also needs a complete W burst
  // (counted over all IDs, since beats carry no ID).
  // ------------------------------------------------------------------------------------------
  logic [CntW-1:0] wr_open                                                                [NumIds];
  logic [CntW-1:0] w_done_cnt;  // complete W bursts with an accepted AW, not yet answered
  logic [CntW-1:0] wr_b_cnt;  // B accepted
  logic [CntW-1:0] w_bursts;  // W bursts completed (WLAST)
  logic [CntW-1:0] aw_cnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) wr_open[i] <= '0;
      wr_b_cnt <= '0;
      w_bursts <= '0;
      aw_cnt   <= '0;
    end else begin
      // Per ID: + 1 for an AW of that ID, - 1 for a B of it, unchanged for both in one cycle.
      // Only the AW's and the B's counters can change, so only they are written (aw_id and
      // b_id index every one of the NumIds = 2^IdW counters); the same values as a loop that
      // writes all NumIds counters every cycle, without the simulation cost of that loop.
      if (aw_hs && !(b_hs && b_id == aw_id)) wr_open[aw_id] <= wr_open[aw_id] + 1;
      if (b_hs && !(aw_hs && aw_id == b_id)) wr_open[b_id] <= wr_open[b_id] - 1;
      if (b_hs) wr_b_cnt <= wr_b_cnt + 1;
      if (w_hs && w_last) w_bursts <= w_bursts + 1;
      if (aw_hs) aw_cnt <= aw_cnt + 1;
    end
  end

  // Writes with both their AW and their last beat, not yet answered.
  assign w_done_cnt = ((w_bursts < aw_cnt) ? w_bursts : aw_cnt) - wr_b_cnt;

  logic b_id_fail_q = 1'b0;
  always_ff @(posedge clk_i) b_id_fail_q <= rst_ni && b_valid && (wr_open[b_id] == '0);

  `ORI_AXI_CHK_LATE(b_id_outstanding, b_id_fail_q)
  `ORI_ASSERT(b_after_w, b_valid |-> w_done_cnt != '0, clk_i, rst_ni)

  // ------------------------------------------------------------------------------------------
  // Reads: per ID, a FIFO of the lengths of accepted ARs and the beat count of the oldest.
  // ------------------------------------------------------------------------------------------
  logic [    7:0] rd_len                                       [NumIds] [MaxOutPerId];
  logic [SlotW:0] rd_wr                                        [NumIds];
  logic [SlotW:0] rd_rd                                        [NumIds];
  logic [    7:0] rd_beat                                      [NumIds];
  logic           rd_overflow;

  wire            r_open = (rd_wr[r_id] != rd_rd[r_id]);
  // Unused when Lite = 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire  [    7:0] r_len = rd_len[r_id][rd_rd[r_id][SlotW-1:0]];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_overflow = ar_hs && ((rd_wr[ar_id] - rd_rd[ar_id]) == (SlotW + 1)'(MaxOutPerId));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        rd_wr[i]   <= '0;
        rd_rd[i]   <= '0;
        rd_beat[i] <= '0;
      end
    end else begin
      if (ar_hs && !rd_overflow) begin
        rd_len[ar_id][rd_wr[ar_id][SlotW-1:0]] <= ar_len;
        rd_wr[ar_id]                           <= rd_wr[ar_id] + 1;
      end
      if (r_hs && r_open) begin
        if (r_last) begin
          rd_beat[r_id] <= '0;
          rd_rd[r_id]   <= rd_rd[r_id] + 1;
        end else begin
          rd_beat[r_id] <= rd_beat[r_id] + 1;
        end
      end
    end
  end

  logic r_id_fail_q = 1'b0;
  logic r_last_fail_q = 1'b0;
  logic rd_bound_fail_q = 1'b0;
  always_ff @(posedge clk_i) begin
    r_id_fail_q     <= rst_ni && r_valid && !r_open;
    r_last_fail_q   <= rst_ni && r_valid && r_open && (r_last != (rd_beat[r_id] == r_len));
    rd_bound_fail_q <= rst_ni && rd_overflow;
  end

  `ORI_AXI_CHK_LATE(r_id_outstanding, r_id_fail_q)
  if (!Lite) begin : gen_rlast
    `ORI_AXI_CHK_LATE(r_last_on_len, r_last_fail_q)
  end else begin : gen_lite_rlast
    `ORI_ASSERT(r_last_single, r_valid |-> r_last, clk_i, rst_ni)
  end
  `ORI_AXI_CHK_LATE(rd_track_bound, rd_bound_fail_q)

  `undef ORI_AXI_CHK_LATE

endmodule
