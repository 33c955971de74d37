// ori_ni_mi_wbuf: W buffer of the manager interface, the store-and-forward buffer of the write
// direction: Depth beats (two 16-beat bursts by default, at least one) behind the clock
// crossing's W FIFO. W beats are taken whether or not their AW has arrived; w_ready_o is the
// registered not-full flag. A segment is the run of beats up to and including a WLAST (every
// beat on AXI4-Lite). Each stored beat carries its index in its segment (saturating at
// MaxBurstBeats) and whether every strobe of its segment up to and including it is set. The
// W packer keeps the head at a segment start and names the front burst by len_i (beats - 1):
//   complete_o  the burst can be sent: beat len_i is stored and in the head segment, or the
//               head segment has ended early (a WLAST is stored)
//   partial_o   a strobe flit is needed: some strobe of beats 0..len_i is clear, or the burst
//               ends early and its missing beats are sent with strobes 0
//   mismatch_o  WLAST is not on beat len_i (early or missing)
// strb_flit_o is strobe flit strb_idx_i of the burst: the strobes of FlitW / StrbW beats, zero
// for beats past len_i or past the segment's WLAST. The flag and strobe read ports are
// combinational from the pointers; the head beat leaves on pop_i.
// Storage: WDATA in an ori_tech_ram_2p (register-file macros where the wrapper's rule puts
// them), read at the pop: pop_data_o is the data of the beat popped in the previous cycle, held
// until the next pop. Strobes, WUSER, WLAST and the segment state, which the packer reads
// ahead of the head, are flops beside it. With Axi5 a poison flag per beat (flops, read at the
// pop like the data: pop_poison_o belongs to pop_data_o); without it 0 and no flop.
`include "ori_assert.svh"

module ori_ni_mi_wbuf #(
    parameter  ori_pkg::cfg_t Cfg      = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite     = 1'b0,
    parameter  bit            Axi5     = 1'b0,
    parameter  int unsigned   Depth    = 2 * ori_pkg::MaxBurstBeats,
    localparam int unsigned   DataW    = Cfg.axi_data_w,
    localparam int unsigned   StrbW    = Cfg.axi_data_w / 8,
    localparam int unsigned   UserW    = Cfg.axi_user_w,
    localparam int unsigned   FlitW    = Cfg.flit_data_w,
    localparam int unsigned   BeatsW   = ori_pkg::BeatsW,
    localparam int unsigned   StrbIdxW = ori_pkg::clog2_min1(ori_pkg::MaxBurstBeats * StrbW / FlitW)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // AXI W channel (NoC clock side of the clock crossing)
    input  logic                w_valid_i,
    output logic                w_ready_o,
    input  logic [   DataW-1:0] w_data_i,
    input  logic [   StrbW-1:0] w_strb_i,
    input  logic                w_last_i,
    input  logic [   UserW-1:0] w_user_i,
    input  logic                w_poison_i,    // AXI5: the beat travels poisoned
    // Head beat
    output logic                head_valid_o,
    output logic [   UserW-1:0] head_user_o,
    output logic                head_last_o,
    input  logic                pop_i,
    output logic [   DataW-1:0] pop_data_o,    // data of the beat popped in the previous cycle
    output logic                pop_poison_o,  // its poison flag (AXI5)
    // Burst at the front
    input  logic [  BeatsW-1:0] len_i,
    output logic                complete_o,
    output logic                partial_o,
    output logic                mismatch_o,
    input  logic [StrbIdxW-1:0] strb_idx_i,
    output logic [   FlitW-1:0] strb_flit_o,
    // Status
    output logic                empty_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned SegW = BeatsW + 1;  // index in segment, saturating at 16
  localparam logic [SegW-1:0] SegSat = SegW'(ori_pkg::MaxBurstBeats);
  localparam int unsigned BeatsPerStrbFlit = FlitW / StrbW;
  localparam int unsigned StrbShift = $clog2(BeatsPerStrbFlit);

  `ORI_ASSERT_INIT(DepthPow2, (Depth >= ori_pkg::MaxBurstBeats) && ((Depth & (Depth - 1)) == 0))
  `ORI_ASSERT_INIT(StrbFitsFlit,
                   (FlitW % StrbW == 0) && ((BeatsPerStrbFlit & (BeatsPerStrbFlit - 1)) == 0))

  logic [ Depth-1:0][StrbW-1:0] strb_q;
  logic [ Depth-1:0][UserW-1:0] user_q;
  logic [ Depth-1:0]            last_q;
  logic [ Depth-1:0][ SegW-1:0] seg_idx_q;
  logic [ Depth-1:0]            ones_q;

  logic                         push;
  logic [  PtrW-1:0]            wr_ptr_q;
  logic [  PtrW-1:0]            rd_ptr_q;
  logic [LevelW-1:0]            level_q;
  logic [LevelW-1:0]            level_d;
  logic [LevelW-1:0]            lasts_q;  // stored beats that end a segment
  logic [LevelW-1:0]            lasts_d;
  logic [  SegW-1:0]            seg_cnt_q;  // index of the next beat in the open segment
  logic [  SegW-1:0]            seg_cnt_d;
  logic                         seg_ones_q;  // every strobe of the open segment so far was set
  logic                         seg_ones_d;
  logic                         in_last;
  logic                         in_ones;

  assign w_ready_o = (level_q != LevelW'(Depth));
  assign push      = w_valid_i && w_ready_o;
  assign in_last   = Lite ? 1'b1 : w_last_i;
  assign in_ones   = seg_ones_q && (&w_strb_i);

  // ------------------------------------------------------------------------------------------
  // Intake: segment bookkeeping of the beat being written
  // ------------------------------------------------------------------------------------------
  always_comb begin : segment_next
    seg_cnt_d  = seg_cnt_q;
    seg_ones_d = seg_ones_q;
    if (push) begin
      if (in_last) begin
        seg_cnt_d  = '0;
        seg_ones_d = 1'b1;
      end else begin
        seg_cnt_d  = (seg_cnt_q == SegSat) ? SegSat : seg_cnt_q + SegW'(1);
        seg_ones_d = in_ones;
      end
    end
  end

  always_comb begin : level_next
    level_d = level_q;
    lasts_d = lasts_q;
    if (push) begin
      level_d = level_d + LevelW'(1);
      if (in_last) lasts_d = lasts_d + LevelW'(1);
    end
    if (pop_i) begin
      level_d = level_d - LevelW'(1);
      if (last_q[rd_ptr_q]) lasts_d = lasts_d - LevelW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      level_q    <= '0;
      lasts_q    <= '0;
      seg_cnt_q  <= '0;
      seg_ones_q <= 1'b1;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + PtrW'(1);
      if (pop_i) rd_ptr_q <= rd_ptr_q + PtrW'(1);
      level_q    <= level_d;
      lasts_q    <= lasts_d;
      seg_cnt_q  <= seg_cnt_d;
      seg_ones_q <= seg_ones_d;
    end
  end

  // The flags are read only for entries below the level, so they need no reset either.
  always_ff @(posedge clk_i) begin : storage
    if (push) begin
      strb_q[wr_ptr_q]    <= w_strb_i;
      user_q[wr_ptr_q]    <= w_user_i;
      last_q[wr_ptr_q]    <= in_last;
      seg_idx_q[wr_ptr_q] <= seg_cnt_q;
      ones_q[wr_ptr_q]    <= in_ones;
    end
  end

  // WDATA array: written at the push, read at the pop. A popped entry was written at an
  // earlier edge (the buffer is not empty), and a push and a pop never name one entry.
  ori_tech_ram_2p #(
      .Width(DataW),
      .Depth(Depth)
  ) u_data (
      .clk_i    (clk_i),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(w_data_i),
      .rd_en_i  (pop_i),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(pop_data_o)
  );

  // Poison flags: written with the beat, read at its pop like the RAM.
  if (Axi5) begin : g_poison
    logic [Depth-1:0] poison_q;
    logic             pop_poison_q;

    always_ff @(posedge clk_i) begin : poison_store
      if (push) poison_q[wr_ptr_q] <= w_poison_i;
    end

    always_ff @(posedge clk_i) begin : poison_read
      if (pop_i) pop_poison_q <= poison_q[rd_ptr_q];
    end

    assign pop_poison_o = pop_poison_q;
  end else begin : g_no_poison
    assign pop_poison_o = 1'b0;

    logic unused_poison;
    assign unused_poison = w_poison_i;
  end

  // ------------------------------------------------------------------------------------------
  // Head beat
  // ------------------------------------------------------------------------------------------
  assign head_valid_o = (level_q != '0);
  assign empty_o      = (level_q == '0);
  assign head_user_o  = user_q[rd_ptr_q];
  assign head_last_o  = last_q[rd_ptr_q];

  // ------------------------------------------------------------------------------------------
  // Burst at the front. Beat k of the head segment sits at rd_ptr + k and has index k; an
  // entry at that position with another index belongs to a later segment, so the head segment
  // ended before beat k.
  // ------------------------------------------------------------------------------------------
  logic [PtrW-1:0] len_ptr;
  logic            len_stored;
  logic            len_in_seg;

  assign len_ptr    = rd_ptr_q + PtrW'(len_i);
  assign len_stored = (level_q > LevelW'(len_i));
  assign len_in_seg = (seg_idx_q[len_ptr] == SegW'(len_i));

  always_comb begin : burst_state
    complete_o = len_stored || (lasts_q != '0);
    if (len_stored && len_in_seg) begin
      partial_o  = !ones_q[len_ptr];
      mismatch_o = !last_q[len_ptr];
    end else begin
      partial_o  = 1'b1;
      mismatch_o = 1'b1;
    end
  end

  always_comb begin : strobe_flit
    logic [SegW-1:0] beat;
    logic [PtrW-1:0] ptr;
    strb_flit_o = '0;
    for (int unsigned k = 0; k < BeatsPerStrbFlit; k++) begin
      beat = (SegW'(strb_idx_i) << StrbShift) + SegW'(k);
      ptr  = rd_ptr_q + PtrW'(beat);
      if ((beat <= SegW'(len_i)) && (LevelW'(beat) < level_q) && (seg_idx_q[ptr] == beat)) begin
        strb_flit_o[k*StrbW+:StrbW] = strb_q[ptr];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(NoPopWhenEmpty, pop_i |-> head_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(LevelInRange, level_q <= LevelW'(Depth), clk_i, rst_ni)
  `ORI_ASSERT(LastsInRange, lasts_q <= level_q, clk_i, rst_ni)
  `ORI_ASSERT(NoReadOfWrittenWord, (push && pop_i) |-> (wr_ptr_q != rd_ptr_q), clk_i, rst_ni)
  `ORI_ASSUME(WValidHeld, (w_valid_i && !w_ready_o) |=> w_valid_i, clk_i, rst_ni)

endmodule
