// ori_ni_si_rbuf: R buffer of the subordinate interface, store-and-forward.
// R beats (from the read tracker: the subordinate's, or the SI's own answers, each with the
// {slot, epoch} of its read) go into a beat queue of two whole bursts (2 * 16 beats of RDATA).
// Consecutive beats of one {source, tag, slot, epoch, resp} form a run; a run closes at the
// beat marked last, or when a beat of another run arrives (that beat is taken one cycle
// later, after the close). A closed run is one R packet: its descriptor {source, tag, slot,
// epoch, resp, beats_m1, last, first = beat index of its first beat, user of its first beat}
// goes into the descriptor queue, so the packer sees a packet only when all its beats are in.
// The open run's key is shown on run_o (registers, in the beat fields); the
// read tracker tells on beat_same_i whether the offered beat belongs to it, from its entry
// registers, so that no key compare of the offered beat is on the R handshake path.
// Handshakes: beat_ready_o = room in both queues and no close pending (combinational from
// beat_same_i); the packer reads desc_o (valid/ready, popped after the tail) and pops each beat
// before its first flit (beat_pop_i): the beat queue is an ori_tech_ram_2p (register-file
// macros where the wrapper's rule puts them) read at the pop, and beat_data_o is the data of
// the beat popped in the previous cycle, held until the next pop.
// With Axi5 each beat also stores its poison flag (RPOISON or a failed RDATACHK) as one more
// RAM bit, read with the data (beat_poison_o); without it beat_poison_o is 0.
// Latency: the last beat of a run accepted in t -> descriptor valid in t+1.
`include "ori_assert.svh"

module ori_ni_si_rbuf #(
    parameter  ori_pkg::cfg_t Cfg      = ori_cfg_pkg::EdgeCfg,
    parameter  type           r_beat_t = logic,
    parameter  type           r_desc_t = logic,
    parameter  bit            Axi5     = 1'b0,
    localparam int unsigned   DataW    = Cfg.axi_data_w
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // R beats
    input  logic                beat_valid_i,
    output logic                beat_ready_o,
    input  r_beat_t             beat_i,
    // Open run (its key in the fields src, tag, slot, epoch, resp), and whether the offered
    // beat has that key
    output r_beat_t             run_o,
    input  logic                beat_same_i,
    // R packets to the response packer
    output logic                desc_valid_o,
    input  logic                desc_ready_i,
    output r_desc_t             desc_o,
    output logic    [DataW-1:0] beat_data_o,
    output logic                beat_poison_o,  // AXI5: the popped beat is poisoned
    input  logic                beat_pop_i,
    // Nothing buffered, no run open (for idle_o)
    output logic                empty_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned SlotW = ori_pkg::SlotW;
  localparam int unsigned EpochW = ori_pkg::EpochW;
  localparam int unsigned BeatDepth = 2 * ori_pkg::MaxBurstBeats;
  localparam int unsigned DescDepth = 4;
  localparam logic [BeatsW-1:0] FullM1 = BeatsW'(ori_pkg::MaxBurstBeats - 2);  // 15 beats held

  // What the beats of one run (one R packet) share.
  typedef struct packed {
    logic [NodeW-1:0]  src;
    logic [TagW-1:0]   tag;
    logic [SlotW-1:0]  slot;
    logic [EpochW-1:0] epoch;
    logic [RespW-1:0]  resp;
  } run_key_t;

  logic                  run_active_d;
  logic                  run_active_q;
  run_key_t              run_key_q;
  logic     [ UserW-1:0] run_user_q;
  logic     [BeatsW-1:0] run_first_q;
  logic     [BeatsW-1:0] run_beats_m1_d;
  logic     [BeatsW-1:0] run_beats_m1_q;
  run_key_t              r_key;
  logic                  change;
  logic                  close_change;  // close the open run: a different beat is waiting
  logic                  close_last;  // the accepted beat closes its run
  logic                  beat_ready;
  logic                  desc_wr_ready;
  logic                  r_fire;
  logic                  desc_push;
  r_desc_t               desc_d;
  logic                  beat_q_valid;

  assign r_key = '{
          src: beat_i.src,
          tag: beat_i.tag,
          slot: beat_i.slot,
          epoch: beat_i.epoch,
          resp: beat_i.resp
      };
  // beat_same_i equals (r_key == run_key_q) while a run is open (assertion below).
  assign change = run_active_q && !beat_same_i;

  always_comb begin : run_out_build
    run_o       = '0;
    run_o.src   = run_key_q.src;
    run_o.tag   = run_key_q.tag;
    run_o.slot  = run_key_q.slot;
    run_o.epoch = run_key_q.epoch;
    run_o.resp  = run_key_q.resp;
  end

  assign beat_ready_o = beat_ready && desc_wr_ready && !change;
  assign r_fire       = beat_valid_i && beat_ready_o;
  assign close_change = beat_valid_i && change;
  // A run also closes at 16 beats; a burst is never longer (the read tracker ends it there).
  assign close_last   = r_fire && (beat_i.last || (run_active_q && run_beats_m1_q == FullM1));

  assign desc_push    = (close_change && desc_wr_ready) || close_last;

  // ------------------------------------------------------------------------------------------
  // Descriptor of the run that closes
  // ------------------------------------------------------------------------------------------
  always_comb begin : desc_build
    desc_d = '0;
    if (close_change) begin
      desc_d.src      = run_key_q.src;
      desc_d.tag      = run_key_q.tag;
      desc_d.slot     = run_key_q.slot;
      desc_d.epoch    = run_key_q.epoch;
      desc_d.resp     = run_key_q.resp;
      desc_d.beats_m1 = run_beats_m1_q;
      desc_d.last     = 1'b0;
      desc_d.first    = run_first_q;
      desc_d.user     = run_user_q;
    end else begin
      desc_d.src      = beat_i.src;
      desc_d.tag      = beat_i.tag;
      desc_d.slot     = beat_i.slot;
      desc_d.epoch    = beat_i.epoch;
      desc_d.resp     = beat_i.resp;
      desc_d.beats_m1 = run_active_q ? run_beats_m1_q + 1'b1 : '0;
      desc_d.last     = beat_i.last;
      desc_d.first    = run_active_q ? run_first_q : beat_i.idx;
      desc_d.user     = run_active_q ? run_user_q : beat_i.user;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Open run
  // ------------------------------------------------------------------------------------------
  always_comb begin : run_next
    run_active_d   = run_active_q;
    run_beats_m1_d = run_beats_m1_q;
    if (close_change && desc_wr_ready) begin
      run_active_d = 1'b0;
    end else if (close_last) begin
      run_active_d = 1'b0;
    end else if (r_fire) begin
      run_active_d   = 1'b1;
      run_beats_m1_d = run_active_q ? run_beats_m1_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : run_ctrl_reg
    if (!rst_ni) begin
      run_active_q   <= 1'b0;
      run_beats_m1_q <= '0;
    end else begin
      run_active_q   <= run_active_d;
      run_beats_m1_q <= run_beats_m1_d;
    end
  end

  // Run fields, loaded by the first beat of a run.
  always_ff @(posedge clk_i) begin : run_data_reg
    if (r_fire && !run_active_q) begin
      run_key_q   <= r_key;
      run_user_q  <= beat_i.user;
      run_first_q <= beat_i.idx;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Beat queue: RDATA in a two-port RAM, pointers and level in flops. A popped entry was
  // written at an earlier edge (the queue is not empty), and a write and a pop never name one
  // entry (the write needs a free entry, the pop a stored one).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BeatPtrW = $clog2(BeatDepth);
  localparam int unsigned BeatLevelW = $clog2(BeatDepth + 1);

  logic [  BeatPtrW-1:0] beat_wr_ptr_q;
  logic [  BeatPtrW-1:0] beat_rd_ptr_q;
  logic [BeatLevelW-1:0] beat_queue_level;
  logic [BeatLevelW-1:0] beat_level_d;

  `ORI_ASSERT_INIT(BeatDepthPow2, (BeatDepth & (BeatDepth - 1)) == 0)

  assign beat_ready   = (beat_queue_level != BeatLevelW'(BeatDepth));
  assign beat_q_valid = (beat_queue_level != '0);

  always_comb begin : beat_level_next
    beat_level_d = beat_queue_level;
    if (r_fire && !beat_pop_i) beat_level_d = beat_queue_level + BeatLevelW'(1);
    if (!r_fire && beat_pop_i) beat_level_d = beat_queue_level - BeatLevelW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : beat_ptr_regs
    if (!rst_ni) begin
      beat_wr_ptr_q    <= '0;
      beat_rd_ptr_q    <= '0;
      beat_queue_level <= '0;
    end else begin
      if (r_fire) beat_wr_ptr_q <= beat_wr_ptr_q + BeatPtrW'(1);
      if (beat_pop_i) beat_rd_ptr_q <= beat_rd_ptr_q + BeatPtrW'(1);
      beat_queue_level <= beat_level_d;
    end
  end

  if (Axi5) begin : g_beat_poison
    ori_tech_ram_2p #(
        .Width(DataW + 1),
        .Depth(BeatDepth)
    ) u_beat_queue (
        .clk_i    (clk_i),
        .wr_en_i  (r_fire),
        .wr_addr_i(beat_wr_ptr_q),
        .wr_data_i({beat_i.poison, beat_i.data}),
        .rd_en_i  (beat_pop_i),
        .rd_addr_i(beat_rd_ptr_q),
        .rd_data_o({beat_poison_o, beat_data_o})
    );
  end else begin : g_beat
    ori_tech_ram_2p #(
        .Width(DataW),
        .Depth(BeatDepth)
    ) u_beat_queue (
        .clk_i    (clk_i),
        .wr_en_i  (r_fire),
        .wr_addr_i(beat_wr_ptr_q),
        .wr_data_i(beat_i.data),
        .rd_en_i  (beat_pop_i),
        .rd_addr_i(beat_rd_ptr_q),
        .rd_data_o(beat_data_o)
    );

    assign beat_poison_o = 1'b0;

    logic unused_poison;
    assign unused_poison = beat_i.poison;
  end

  logic [$clog2(DescDepth+1)-1:0] unused_desc_queue_level;

  ori_fifo #(
      .Depth (DescDepth),
      .data_t(r_desc_t)
  ) u_desc_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(desc_push),
      .wr_ready_o(desc_wr_ready),
      .wr_data_i (desc_d),
      .rd_valid_o(desc_valid_o),
      .rd_ready_i(desc_ready_i),
      .rd_data_o (desc_o),
      .level_o   (unused_desc_queue_level)
  );

  assign empty_o = (beat_queue_level == '0) && !desc_valid_o && !run_active_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(BeatPopWhenValid, beat_pop_i |-> beat_q_valid, clk_i, rst_ni)
  `ORI_ASSERT(NoReadOfWrittenWord, (r_fire && beat_pop_i) |-> (beat_wr_ptr_q != beat_rd_ptr_q),
              clk_i, rst_ni)
  `ORI_ASSERT(RunInBurst, (r_fire && run_active_q && run_beats_m1_q == FullM1) |-> beat_i.last,
              clk_i, rst_ni)
  `ORI_ASSERT(BeatSameIsKey,
              (beat_valid_i && run_active_q) |-> (beat_same_i == (r_key == run_key_q)), clk_i,
              rst_ni)
  `ORI_ASSERT(CloseOnePerCycle, !(close_change && close_last), clk_i, rst_ni)

endmodule
