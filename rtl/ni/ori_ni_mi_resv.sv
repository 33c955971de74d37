// ori_ni_mi_resv: response reservation of the manager interface (AXI network interface
// specification, "Response buffers and reservation"). Registered counts of free B entries,
// free R beats and read tokens. An AW may issue with a free B entry; a network AR with len + 2
// free R beats (len + 1 for itself, one for a local beat taken in the same cycle) and a free
// read token (at most NumSlots reads hold a reservation, which bounds the read time-stamp
// queue); a local AR (DECERR, SLVERR, up to 256 beats) with a read token only: each of its
// beats takes one free R beat as it enters the R buffer (local_ok_o). The counts are taken at
// issue and returned at the AXI handshakes: one B entry per B, one R beat per R beat, one token
// per RLAST.
// Latency: the checks read the registered counts; an update in cycle t is seen in t+1, and at
// most one request issues and one local beat enters per cycle, so nothing over-reserves.
`include "ori_assert.svh"

module ori_ni_mi_resv #(
    parameter  ori_pkg::cfg_t Cfg  = ori_cfg_pkg::EdgeCfg,
    localparam int unsigned   LenW = ori_pkg::AxiLenW
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Issue check, for the decoded AR's len
    input  logic [LenW-1:0] ar_len_i,
    output logic            aw_ok_o,        // a B entry is free
    output logic            ar_ok_o,        // network AR: len + 2 R beats and a read token free
    output logic            tok_ok_o,       // local AR: a read token free
    // Issue: take the reservation
    input  logic            issue_i,
    input  logic            issue_read_i,
    input  logic            issue_net_i,
    input  logic [LenW-1:0] issue_len_i,
    // Local R beat of a local read: may enter the R buffer; enters
    output logic            local_ok_o,
    input  logic            local_beat_i,
    // AXI handshakes: return it
    input  logic            b_done_i,
    input  logic            r_done_i,
    input  logic            r_last_done_i,
    // Status
    output logic            idle_o          // every reservation returned
);

  localparam int unsigned NumSlots = Cfg.mi_outstanding;
  localparam int unsigned RDepth = Cfg.mi_rbuf_beats;
  localparam int unsigned BCntW = $clog2(NumSlots + 1);
  localparam int unsigned RCntW = $clog2(RDepth + 1);
  localparam logic [BCntW-1:0] BFull = BCntW'(NumSlots);
  localparam logic [RCntW-1:0] RFull = RCntW'(RDepth);

  `ORI_ASSERT_INIT(RDepthInRange, RDepth >= ori_pkg::MaxBurstBeats)

  logic [BCntW-1:0] b_free_q;
  logic [BCntW-1:0] b_free_d;
  logic [RCntW-1:0] r_free_q;
  logic [RCntW-1:0] r_free_d;
  logic [BCntW-1:0] tok_q;
  logic [BCntW-1:0] tok_d;
  logic             take_b;
  logic             take_r;
  logic             take_net_r;

  assign aw_ok_o = (b_free_q != '0);
  // ar_len_i is the decoded read's; a local read (len up to 255) needs no free beats here.
  assign ar_ok_o    = (tok_q != '0) &&
      ((RCntW + 1)'(r_free_q) > ((RCntW + 1)'(ar_len_i[3:0]) + (RCntW + 1)'(1)));
  assign local_ok_o = (r_free_q != '0);
  assign tok_ok_o = (tok_q != '0);
  assign take_b = issue_i && !issue_read_i;
  assign take_r = issue_i && issue_read_i;
  assign take_net_r = take_r && issue_net_i;

  always_comb begin : count_next
    b_free_d = b_free_q + BCntW'(b_done_i) - BCntW'(take_b);
    r_free_d = r_free_q + RCntW'(r_done_i) - RCntW'(local_beat_i);
    if (take_net_r) r_free_d = r_free_d - RCntW'(issue_len_i[3:0]) - RCntW'(1);
    tok_d = tok_q + BCntW'(r_last_done_i) - BCntW'(take_r);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_regs
    if (!rst_ni) begin
      b_free_q <= BFull;
      r_free_q <= RFull;
      tok_q    <= BFull;
    end else begin
      b_free_q <= b_free_d;
      r_free_q <= r_free_d;
      tok_q    <= tok_d;
    end
  end

  assign idle_o = (b_free_q == BFull) && (r_free_q == RFull) && (tok_q == BFull);

  `ORI_ASSERT(TakeBWhenFree, take_b |-> aw_ok_o, clk_i, rst_ni)
  `ORI_ASSERT(TakeRWhenFree, take_net_r |-> (ar_ok_o && (issue_len_i == ar_len_i)), clk_i, rst_ni)
  `ORI_ASSERT(TakeTokenWhenFree, take_r |-> (tok_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(NetReadLegal, take_net_r |-> (issue_len_i < LenW'(ori_pkg::MaxBurstBeats)), clk_i,
              rst_ni)
  `ORI_ASSERT(LocalBeatWhenFree, local_beat_i |-> local_ok_o, clk_i, rst_ni)
  `ORI_ASSERT(BFreeInRange, b_free_q <= BFull, clk_i, rst_ni)
  `ORI_ASSERT(RFreeInRange, r_free_q <= RFull, clk_i, rst_ni)
  `ORI_ASSERT(TokInRange, tok_q <= BFull, clk_i, rst_ni)
  `ORI_ASSERT(BReturnTaken, b_done_i |-> (b_free_q != BFull), clk_i, rst_ni)
  `ORI_ASSERT(RReturnTaken, r_done_i |-> (r_free_q != RFull), clk_i, rst_ni)

endmodule
