// ori_ni_si_wstore: pending-write store of the subordinate interface. One FIFO per source (per
// manager interface of the configuration), each of Cfg.mi_outstanding entries, so it cannot
// fill: an MI never has more AWs outstanding than that. All FIFOs share one array addressed
// {source index, slot}; per-source write pointer, read pointer and count are flops.
// The array holds the request fields: an ori_tech_ram_2p when it exceeds 4,096 bits, flops
// otherwise (same one-cycle read latency). Beside it, in flops, each slot keeps AxLEN[3:0], the
// write sequence number and the discard mark, so that the W unpacker sees them for the oldest
// AW of any source without a RAM access.
// Push: push_i writes at the source's write pointer (never refused); a push whose source is
// not a manager interface (a header corrupted past SECDED) is dropped and pulses push_drop_o.
// Query: combinational for query_src_i. Pop: pop_i removes that source's oldest entry; a
// non-discarded entry appears on aw_valid_o / aw_o in the next cycle for one cycle.
// A slot is read at least one cycle after it was written (count is a register), so the RAM
// never reads the word it writes in the same cycle (assertion NoReadOfWrittenWord).
`include "ori_assert.svh"

module ori_ni_si_wstore #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           req_t     = logic,
    parameter  type           src_req_t = logic,
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   WseqW     = ori_pkg::WseqW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Push from the request unpacker
    input  logic                  push_i,
    input  src_req_t              push_data_i,
    input  logic     [ WseqW-1:0] push_wseq_i,
    input  logic                  push_discard_i,
    output logic                  push_drop_o,
    // Oldest entry of a source, for the W unpacker
    input  logic     [ NodeW-1:0] query_src_i,
    output logic                  query_src_mi_o,
    output logic                  query_avail_o,
    output logic     [BeatsW-1:0] query_len_o,
    output logic     [ WseqW-1:0] query_wseq_o,
    output logic                  query_discard_o,
    // Pop of the queried source's oldest entry
    input  logic                  pop_i,
    // Popped AW (not discarded), one cycle after the pop
    output logic                  aw_valid_o,
    output src_req_t              aw_o
);

  localparam int unsigned NumRouters = ori_pkg::num_routers(Cfg);
  localparam int unsigned NumSrc = ori_pkg::num_mi(Cfg);
  localparam int unsigned SrcIdxW = ori_pkg::clog2_min1(NumSrc);
  localparam int unsigned Slots = Cfg.mi_outstanding;
  localparam int unsigned SlotW = ori_pkg::clog2_min1(Slots);
  localparam int unsigned SlotsPow2 = 1 << SlotW;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned ReqW = $bits(req_t);
  localparam int unsigned Words = NumSrc * SlotsPow2;
  localparam int unsigned AddrW = SrcIdxW + SlotW;
  localparam bit UseRam = (NumSrc * Slots * ReqW) > 4096;
  localparam logic [SlotW-1:0] LastSlot = SlotW'(Slots - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Slots);

  typedef struct packed {
    logic [BeatsW-1:0] len;
    logic [WseqW-1:0]  wseq;
    logic              discard;
  } side_t;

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

  localparam logic [NumRouters-1:0][SrcIdxW-1:0] SrcIdx = src_idx_tbl();
  localparam logic [NumRouters-1:0] SrcIsMi = src_is_mi_tbl();

  `ORI_ASSERT_INIT(HasSources, NumSrc >= 1)
  `ORI_ASSERT_INIT(WordsAddressable, Words <= (1 << AddrW))

  logic                               push_ok;
  logic  [SrcIdxW-1:0]                push_idx;
  logic  [SrcIdxW-1:0]                query_idx;
  logic  [ NumSrc-1:0][    SlotW-1:0] wr_ptr_d;
  logic  [ NumSrc-1:0][    SlotW-1:0] wr_ptr_q;
  logic  [ NumSrc-1:0][    SlotW-1:0] rd_ptr_d;
  logic  [ NumSrc-1:0][    SlotW-1:0] rd_ptr_q;
  logic  [ NumSrc-1:0][   CountW-1:0] count_d;
  logic  [ NumSrc-1:0][   CountW-1:0] count_q;
  side_t [ NumSrc-1:0][SlotsPow2-1:0] side_q;
  side_t                              push_side;
  side_t                              query_side;
  logic  [  SlotW-1:0]                query_rd_ptr;
  logic  [  AddrW-1:0]                wr_addr;
  logic  [  AddrW-1:0]                rd_addr;
  logic                               ram_wr;
  logic                               ram_rd;
  req_t                               rd_data;
  logic                               out_valid_q;
  logic  [  NodeW-1:0]                out_src_q;

  assign push_idx        = SrcIdx[push_data_i.src];
  assign query_idx       = SrcIdx[query_src_i];
  // SrcIdx maps a router without an MI to another source's FIFO: such a push is dropped.
  assign push_ok         = push_i && SrcIsMi[push_data_i.src];
  assign push_drop_o     = push_i && !SrcIsMi[push_data_i.src];

  // ------------------------------------------------------------------------------------------
  // Query: oldest entry of the queried source
  // ------------------------------------------------------------------------------------------
  assign query_rd_ptr    = rd_ptr_q[query_idx];
  assign query_side      = side_q[query_idx][query_rd_ptr];
  assign query_src_mi_o  = SrcIsMi[query_src_i];
  assign query_avail_o   = (count_q[query_idx] != '0) && SrcIsMi[query_src_i];
  assign query_len_o     = query_side.len;
  assign query_wseq_o    = query_side.wseq;
  assign query_discard_o = query_side.discard;

  // ------------------------------------------------------------------------------------------
  // Per-source pointers and counts
  // ------------------------------------------------------------------------------------------
  always_comb begin : ptr_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      logic push_s;
      logic pop_s;
      push_s = push_ok && (push_idx == SrcIdxW'(s));
      pop_s  = pop_i && (query_idx == SrcIdxW'(s));
      if (push_s) wr_ptr_d[s] = (wr_ptr_q[s] == LastSlot) ? '0 : wr_ptr_q[s] + 1'b1;
      if (pop_s) rd_ptr_d[s] = (rd_ptr_q[s] == LastSlot) ? '0 : rd_ptr_q[s] + 1'b1;
      if (push_s && !pop_s) count_d[s] = count_q[s] + 1'b1;
      if (pop_s && !push_s) count_d[s] = count_q[s] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ptr_reg
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Side flops: AxLEN[3:0], write sequence number and discard mark per slot (datapath, written
  // on push)
  // ------------------------------------------------------------------------------------------
  assign push_side = '{
          len: push_data_i.req.len[BeatsW-1:0],
          wseq: push_wseq_i,
          discard: push_discard_i
      };

  always_ff @(posedge clk_i) begin : side_reg
    if (push_ok) begin
      side_q[push_idx][wr_ptr_q[push_idx]] <= push_side;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request fields: one array, {source index, slot}. A discarded AW is not written.
  // ------------------------------------------------------------------------------------------
  assign wr_addr = {push_idx, wr_ptr_q[push_idx]};
  assign rd_addr = {query_idx, query_rd_ptr};
  assign ram_wr  = push_ok && !push_discard_i;
  assign ram_rd  = pop_i && !query_discard_o;

  if (UseRam) begin : g_ram
    ori_tech_ram_2p #(
        .Width(ReqW),
        .Depth(Words)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_wr),
        .wr_addr_i(wr_addr),
        .wr_data_i(push_data_i.req),
        .rd_en_i  (ram_rd),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );
  end else begin : g_flops
    req_t mem_q   [Words];
    req_t rdata_q;

    always_ff @(posedge clk_i) begin : mem_reg
      if (ram_wr) begin
        mem_q[wr_addr] <= push_data_i.req;
      end
    end

    always_ff @(posedge clk_i) begin : rdata_reg
      if (ram_rd) begin
        rdata_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rdata_q;
  end

  // ------------------------------------------------------------------------------------------
  // Output: the popped AW in the cycle after the pop
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : out_valid_reg
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= ram_rd;
    end
  end

  always_ff @(posedge clk_i) begin : out_src_reg
    if (ram_rd) begin
      out_src_q <= query_src_i;
    end
  end

  assign aw_valid_o = out_valid_q;
  assign aw_o       = '{src: out_src_q, req: rd_data};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoOverflow, push_ok |-> (count_q[push_idx] != FullCount), clk_i, rst_ni)
  `ORI_ASSERT(NoPopWhenEmpty, pop_i |-> query_avail_o, clk_i, rst_ni)
  `ORI_ASSERT(LenInRange, ram_wr |-> (push_data_i.req.len[7:BeatsW] == '0), clk_i, rst_ni)
  // The 2p RAM model returns the old word on a same-address read and write; the count register
  // keeps a slot from being read in its write cycle, so that case never arises.
  `ORI_ASSERT(NoReadOfWrittenWord, (ram_wr && ram_rd) |-> (wr_addr != rd_addr), clk_i, rst_ni)

endmodule
