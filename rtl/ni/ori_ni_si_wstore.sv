// ori_ni_si_wstore: pending-write store of the subordinate interface. One entry per {source MI,
// slot}: an MI holds at most one transaction per slot, so the store never overflows. Entries
// hold the AW request (an ori_tech_ram_2p: register-file macros where the wrapper's rule puts
// them, else flops; a registered read either way) and, in flops, {valid, epoch, len}. Per
// source an order FIFO of mi_outstanding entries {marker, slot, epoch} records the arrival
// order of its AWs (a marker for a poisoned AW); a front whose store entry no longer holds its
// epoch is stale and is popped at once.
// Push: push_i (the tail of an AW on VC2) is never refused; it is registered (write stage) and
// written in the next cycle; an AW for a valid entry replaces it (retire_o). A push from a node
// that is no MI, or with a slot out of range, is dropped (push_drop_o). A full order FIFO takes
// no entry (the AW is still stored).
// Query: combinational for the W head's source and slot: the entry, the order front and whether
// the write stage holds an AW of that source (the W unpacker then waits, so no entry is
// consumed in the cycle it is written and no RAM word is read in the cycle it is written).
// Consume (pair or fill): the entry is cleared and its AW read; it appears on aw_valid_o in the
// next cycle for one cycle. Pop removes the source's order front; retire_i clears the queried
// entry (a stale AW proved by a newer W).
`include "ori_assert.svh"

module ori_ni_si_wstore #(
    parameter ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg,
    parameter type req_t = logic,
    parameter type src_req_t = logic,
    parameter bit Axi5 = 1'b0,  // AXI5: the AW's AxADDRCHK is stored with it
    localparam int unsigned NodeW = ori_pkg::node_w(Cfg),
    localparam int unsigned BeatsW = ori_pkg::BeatsW,
    localparam int unsigned SlotW = ori_pkg::SlotW,
    localparam int unsigned EpochW = ori_pkg::EpochW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Push from the request unpacker (never refused)
    input  logic                  push_i,
    input  src_req_t              push_data_i,
    input  logic                  push_marker_i,
    output logic                  push_drop_o,      // event: push dropped
    output logic                  retire_o,         // event: a valid entry was replaced
    // Query for the W head
    input  logic     [ NodeW-1:0] query_src_i,
    input  logic     [ SlotW-1:0] query_slot_i,
    output logic                  query_busy_o,     // an AW of this source is being written
    output logic                  query_src_mi_o,
    output logic                  query_slot_ok_o,
    output logic                  s_valid_o,        // entry {source, slot}
    output logic     [EpochW-1:0] s_epoch_o,
    output logic     [BeatsW-1:0] s_len_o,
    output logic                  h_valid_o,        // order front of the source
    output logic                  h_marker_o,
    output logic                  h_current_o,
    output logic                  h_stale_o,
    output logic     [ SlotW-1:0] h_slot_o,
    output logic     [BeatsW-1:0] h_len_o,
    // Actions on the queried source
    input  logic                  consume_i,
    input  logic     [ SlotW-1:0] consume_slot_i,
    input  logic                  consume_own_i,    // the write is answered by the SI
    input  logic                  pop_i,
    input  logic                  retire_i,
    // Consumed AW, one cycle after the consume
    output logic                  aw_valid_o,
    output src_req_t              aw_o,
    output logic                  aw_own_o,
    // The write stage holds an AW (for idle_o)
    output logic                  busy_o
);

  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumSrc = ori_pkg::num_mi(Cfg);
  localparam int unsigned SrcIdxW = ori_pkg::clog2_min1(NumSrc);
  localparam int unsigned Slots = Cfg.mi_outstanding;
  localparam int unsigned SlotIdxW = ori_pkg::clog2_min1(Slots);
  localparam int unsigned SlotsPow2 = 1 << SlotIdxW;
  localparam int unsigned OrdDepth = Slots;
  localparam int unsigned OrdPtrW = ori_pkg::clog2_min1(OrdDepth);
  localparam int unsigned OrdCntW = $clog2(OrdDepth + 1);
  localparam int unsigned ReqW = $bits(req_t);
  localparam int unsigned Words = NumSrc * SlotsPow2;
  localparam int unsigned AddrW = SrcIdxW + SlotIdxW;
  localparam logic [OrdPtrW-1:0] OrdLast = OrdPtrW'(OrdDepth - 1);
  localparam logic [OrdCntW-1:0] OrdFull = OrdCntW'(OrdDepth);

  typedef struct packed {
    logic              marker;
    logic [SlotW-1:0]  slot;
    logic [EpochW-1:0] epoch;
  } ord_t;

  // Source index of each router: its position among the MIs (0 for a router without one).
  function automatic logic [NumRouters-1:0][SrcIdxW-1:0] src_idx_tbl();
    logic        [NumRouters-1:0][SrcIdxW-1:0] tbl;
    int unsigned                               count;
    count = 0;
    for (int unsigned r = 0; r < NumRouters; r++) begin
      tbl[r] = SrcIdxW'(count);
      if (ori_pkg::is_mi(Cfg.ep[r])) count++;
    end
    return tbl;
  endfunction

  function automatic logic [NumRouters-1:0] src_is_mi_tbl();
    logic [NumRouters-1:0] tbl;
    for (int unsigned r = 0; r < NumRouters; r++) tbl[r] = ori_pkg::is_mi(Cfg.ep[r]);
    return tbl;
  endfunction

  function automatic logic slot_in_range(input logic [SlotW-1:0] slot);
    return 32'(slot) < Slots;
  endfunction

  localparam logic [NumRouters-1:0][SrcIdxW-1:0] SrcIdx = src_idx_tbl();
  localparam logic [NumRouters-1:0] SrcIsMi = src_is_mi_tbl();

  `ORI_ASSERT_INIT(HasSources, NumSrc >= 1)
  `ORI_ASSERT_INIT(SlotsFitField, (Slots >= 1) && (Slots <= (1 << SlotW)))
  `ORI_ASSERT_INIT(WordsAddressable, Words <= (1 << AddrW))

  // Write stage
  logic ws_valid_q;
  logic ws_marker_q;
  logic [SrcIdxW-1:0] ws_idx_q;
  req_t ws_req_q;
  logic [$bits(push_data_i.addrchk)-1:0] ws_chk_q;
  logic [$bits(push_data_i.addrchk)-1:0] rd_chk;
  logic [SlotIdxW-1:0] ws_slot;
  logic ws_store;  // an AW is written this cycle
  logic push_ok;
  // Side flops
  logic [NumSrc-1:0][SlotsPow2-1:0] sv_d;
  logic [NumSrc-1:0][SlotsPow2-1:0] sv_q;
  logic [NumSrc-1:0][SlotsPow2-1:0][EpochW-1:0] se_q;
  logic [NumSrc-1:0][SlotsPow2-1:0][BeatsW-1:0] sl_q;
  // Order FIFOs
  ord_t [NumSrc-1:0][OrdDepth-1:0] ord_q;
  logic [NumSrc-1:0][OrdPtrW-1:0] ord_wr_d;
  logic [NumSrc-1:0][OrdPtrW-1:0] ord_wr_q;
  logic [NumSrc-1:0][OrdPtrW-1:0] ord_rd_d;
  logic [NumSrc-1:0][OrdPtrW-1:0] ord_rd_q;
  logic [NumSrc-1:0][OrdCntW-1:0] ord_cnt_d;
  logic [NumSrc-1:0][OrdCntW-1:0] ord_cnt_q;
  ord_t [NumSrc-1:0] front;
  logic [NumSrc-1:0] front_valid;
  logic [NumSrc-1:0] front_cur;
  logic [NumSrc-1:0] front_stale;
  logic [NumSrc-1:0] ord_push;
  logic [NumSrc-1:0] ord_pop;
  ord_t ws_ord;
  // Query
  logic [SrcIdxW-1:0] q_idx;
  logic [SlotIdxW-1:0] q_slot;
  logic [SlotIdxW-1:0] c_slot;
  // RAM
  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] rd_addr;
  req_t rd_data;
  logic out_valid_q;
  logic out_own_q;
  logic [NodeW-1:0] out_src_q;

  // ------------------------------------------------------------------------------------------
  // Push and write stage
  // ------------------------------------------------------------------------------------------
  assign push_ok = push_i && SrcIsMi[push_data_i.src] && (push_marker_i || slot_in_range(
      push_data_i.req.slot
  ));
  assign push_drop_o = push_i && !push_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ws_ctrl_reg
    if (!rst_ni) begin
      ws_valid_q <= 1'b0;
    end else begin
      ws_valid_q <= push_ok;
    end
  end

  always_ff @(posedge clk_i) begin : ws_data_reg
    if (push_ok) begin
      ws_marker_q <= push_marker_i;
      ws_idx_q    <= SrcIdx[push_data_i.src];
      ws_req_q    <= push_data_i.req;
      ws_chk_q    <= push_data_i.addrchk;
    end
  end

  assign ws_slot = ws_req_q.slot[SlotIdxW-1:0];
  assign ws_store = ws_valid_q && !ws_marker_q;
  assign retire_o = ws_store && sv_q[ws_idx_q][ws_slot];
  assign busy_o = ws_valid_q;
  assign ws_ord = '{
          marker: ws_marker_q,
          slot: ws_marker_q ? '0 : ws_req_q.slot,
          epoch: ws_marker_q ? '0 : ws_req_q.epoch
      };

  // ------------------------------------------------------------------------------------------
  // Query
  // ------------------------------------------------------------------------------------------
  assign q_idx = SrcIdx[query_src_i];
  assign q_slot = query_slot_i[SlotIdxW-1:0];
  assign c_slot = consume_slot_i[SlotIdxW-1:0];
  assign query_busy_o = ws_valid_q && (ws_idx_q == q_idx);
  assign query_src_mi_o = SrcIsMi[query_src_i];
  assign query_slot_ok_o = slot_in_range(query_slot_i);
  assign s_valid_o = sv_q[q_idx][q_slot] && SrcIsMi[query_src_i];
  assign s_epoch_o = se_q[q_idx][q_slot];
  assign s_len_o = sl_q[q_idx][q_slot];
  assign h_valid_o = front_valid[q_idx] && SrcIsMi[query_src_i];
  assign h_marker_o = front[q_idx].marker;
  assign h_current_o = front_cur[q_idx];
  assign h_stale_o = front_stale[q_idx];
  assign h_slot_o = front[q_idx].slot;
  assign h_len_o = sl_q[q_idx][front[q_idx].slot[SlotIdxW-1:0]];

  // ------------------------------------------------------------------------------------------
  // Order FIFOs: every source's front and its currency in parallel; a stale front is popped.
  // ------------------------------------------------------------------------------------------
  always_comb begin : front_eval
    for (int unsigned s = 0; s < NumSrc; s++) begin
      logic [SlotIdxW-1:0] fs;
      front[s] = ord_q[s][ord_rd_q[s]];
      fs = front[s].slot[SlotIdxW-1:0];
      front_valid[s] = (ord_cnt_q[s] != '0);
      front_cur[s]   = front_valid[s] && !front[s].marker && sv_q[s][fs] &&
          (se_q[s][fs] == front[s].epoch);
      front_stale[s] = front_valid[s] && !front[s].marker && !front_cur[s];
    end
  end

  always_comb begin : ord_next
    ord_wr_d  = ord_wr_q;
    ord_rd_d  = ord_rd_q;
    ord_cnt_d = ord_cnt_q;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      ord_push[s] = ws_valid_q && (ws_idx_q == SrcIdxW'(s)) && (ord_cnt_q[s] != OrdFull);
      ord_pop[s]  = front_stale[s] || (pop_i && (q_idx == SrcIdxW'(s)));
      if (ord_push[s]) ord_wr_d[s] = (ord_wr_q[s] == OrdLast) ? '0 : ord_wr_q[s] + 1'b1;
      if (ord_pop[s]) ord_rd_d[s] = (ord_rd_q[s] == OrdLast) ? '0 : ord_rd_q[s] + 1'b1;
      if (ord_push[s] && !ord_pop[s]) ord_cnt_d[s] = ord_cnt_q[s] + 1'b1;
      if (ord_pop[s] && !ord_push[s]) ord_cnt_d[s] = ord_cnt_q[s] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ord_ctrl_reg
    if (!rst_ni) begin
      ord_wr_q  <= '0;
      ord_rd_q  <= '0;
      ord_cnt_q <= '0;
    end else begin
      ord_wr_q  <= ord_wr_d;
      ord_rd_q  <= ord_rd_d;
      ord_cnt_q <= ord_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin : ord_data_reg
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (ord_push[s]) ord_q[s][ord_wr_q[s]] <= ws_ord;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Side flops. The write stage and the W unpacker's consume or retire never name the same
  // source in one cycle (query_busy_o), so each word has at most one writer per cycle.
  // ------------------------------------------------------------------------------------------
  always_comb begin : sv_next
    sv_d = sv_q;
    if (consume_i) sv_d[q_idx][c_slot] = 1'b0;
    if (retire_i) sv_d[q_idx][q_slot] = 1'b0;
    if (ws_store) sv_d[ws_idx_q][ws_slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : sv_reg
    if (!rst_ni) begin
      sv_q <= '0;
    end else begin
      sv_q <= sv_d;
    end
  end

  always_ff @(posedge clk_i) begin : side_data_reg
    if (ws_store) begin
      se_q[ws_idx_q][ws_slot] <= ws_req_q.epoch;
      sl_q[ws_idx_q][ws_slot] <= ws_req_q.len[BeatsW-1:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request array, word {source index, slot}
  // ------------------------------------------------------------------------------------------
  assign wr_addr = {ws_idx_q, ws_slot};
  assign rd_addr = {q_idx, c_slot};

  // The wrapper chooses register-file macros or flops (both read one cycle after rd_en_i).
  // With Axi5 each word also holds the AW's AxADDRCHK, so the store is covered by parity.
  if (Axi5) begin : g_ram_chk
    ori_tech_ram_2p #(
        .Width(ReqW + $bits(ws_chk_q)),
        .Depth(Words)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ws_store),
        .wr_addr_i(wr_addr),
        .wr_data_i({ws_chk_q, ws_req_q}),
        .rd_en_i  (consume_i),
        .rd_addr_i(rd_addr),
        .rd_data_o({rd_chk, rd_data})
    );
  end else begin : g_ram
    ori_tech_ram_2p #(
        .Width(ReqW),
        .Depth(Words)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ws_store),
        .wr_addr_i(wr_addr),
        .wr_data_i(ws_req_q),
        .rd_en_i  (consume_i),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );

    assign rd_chk = '0;

    logic unused_ws_chk;
    assign unused_ws_chk = ^ws_chk_q;
  end

  // ------------------------------------------------------------------------------------------
  // Output: the consumed AW in the cycle after the consume
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : out_ctrl_reg
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= consume_i;
    end
  end

  always_ff @(posedge clk_i) begin : out_data_reg
    if (consume_i) begin
      out_src_q <= query_src_i;
      out_own_q <= consume_own_i;
    end
  end

  assign aw_valid_o = out_valid_q;
  assign aw_o       = '{src: out_src_q, addrchk: rd_chk, req: rd_data};
  assign aw_own_o   = out_own_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoActionWhileWritten, (consume_i || retire_i || pop_i) |-> !query_busy_o, clk_i,
              rst_ni)
  `ORI_ASSERT(ConsumeValidEntry, consume_i |-> (sv_q[q_idx][c_slot] && query_src_mi_o), clk_i,
              rst_ni)
  `ORI_ASSERT(RetireValidEntry, retire_i |-> s_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(PopOnlyCleanFront, pop_i |-> (h_valid_o && !h_stale_o), clk_i, rst_ni)
  `ORI_ASSERT(OneWriterPerWord, !(consume_i && retire_i), clk_i, rst_ni)
  `ORI_ASSERT(NoReadOfWrittenWord, (ws_store && consume_i) |-> (wr_addr != rd_addr), clk_i, rst_ni)
  `ORI_ASSERT(LenInRange, ws_store |-> (ws_req_q.len[7:BeatsW] == '0), clk_i, rst_ni)
  `ORI_COVER(OrderFifoFull, ws_valid_q && (ord_cnt_q[ws_idx_q] == OrdFull), clk_i, rst_ni)

endmodule
