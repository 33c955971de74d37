// ori_ni_si_rbuf: R buffer of the subordinate interface, store-and-forward.
// R beats from the subordinate go into a beat queue of two whole bursts (2 * 16 beats of
// RDATA). Consecutive beats of one ID and one RRESP form a run; a run closes at RLAST, or when
// a beat of another ID or RRESP arrives (that beat is taken one cycle later, after the close).
// A closed run is one R packet: its descriptor {source, tag, resp, beats_m1, last, RUSER of
// its first beat} goes into the descriptor queue, so the packer sees a packet only when all of
// its beats are buffered.
// Handshakes: r_ready_o = room in both queues and no close pending; the packer reads
// desc_o (valid/ready, popped after the tail) and the beat at beat_data_o (beat_pop_i).
// Latency: the last beat of a run accepted in t -> descriptor valid in t+1.
// r_last_o pulses when a beat with RLAST is accepted (the read is no longer outstanding).
`include "ori_assert.svh"

module ori_ni_si_rbuf #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           axi_rsp_t = logic,
    parameter  type           r_desc_t  = logic,
    localparam int unsigned   DataW     = Cfg.axi_data_w
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // AXI R channel
    input  axi_rsp_t             axi_rsp_i,
    output logic                 r_ready_o,
    output logic                 r_last_o,
    // R packets to the response packer
    output logic                 desc_valid_o,
    input  logic                 desc_ready_i,
    output r_desc_t              desc_o,
    output logic     [DataW-1:0] beat_data_o,
    input  logic                 beat_pop_i
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned KeyW = NodeW + TagW;
  localparam int unsigned BeatDepth = 2 * ori_pkg::MaxBurstBeats;
  localparam int unsigned DescDepth = 4;
  localparam logic [BeatsW-1:0] FullM1 = BeatsW'(ori_pkg::MaxBurstBeats - 2);  // 15 beats held

  `ORI_ASSERT_INIT(IdFitsSourceTag, KeyW <= IdW)

  logic                 run_active_d;
  logic                 run_active_q;
  logic    [  KeyW-1:0] run_key_q;
  logic    [ RespW-1:0] run_resp_q;
  logic    [ UserW-1:0] run_user_q;
  logic    [BeatsW-1:0] run_beats_m1_d;
  logic    [BeatsW-1:0] run_beats_m1_q;
  logic    [  KeyW-1:0] r_key;
  logic                 change;
  logic                 close_change;  // close the open run: a different beat is waiting
  logic                 close_last;  // the accepted beat closes its run
  logic                 beat_ready;
  logic                 desc_wr_ready;
  logic                 r_fire;
  logic                 desc_push;
  r_desc_t              desc_d;
  logic                 beat_q_valid;

  assign r_key        = axi_rsp_i.r.id[KeyW-1:0];
  assign change       = run_active_q && ((r_key != run_key_q) || (axi_rsp_i.r.resp != run_resp_q));

  assign r_ready_o    = beat_ready && desc_wr_ready && !change;
  assign r_fire       = axi_rsp_i.r_valid && r_ready_o;
  assign r_last_o     = r_fire && axi_rsp_i.r.last;
  assign close_change = axi_rsp_i.r_valid && change;
  // A run also closes at 16 beats; a burst is never longer (assertion RunInBurst).
  assign close_last   = r_fire && (axi_rsp_i.r.last || (run_active_q && run_beats_m1_q == FullM1));
  assign desc_push    = (close_change && desc_wr_ready) || close_last;

  // ------------------------------------------------------------------------------------------
  // Descriptor of the run that closes
  // ------------------------------------------------------------------------------------------
  always_comb begin : desc_build
    desc_d = '0;
    if (close_change) begin
      desc_d.src      = run_key_q[KeyW-1:TagW];
      desc_d.tag      = run_key_q[TagW-1:0];
      desc_d.resp     = run_resp_q;
      desc_d.beats_m1 = run_beats_m1_q;
      desc_d.last     = 1'b0;
      desc_d.user     = run_user_q;
    end else begin
      desc_d.src      = r_key[KeyW-1:TagW];
      desc_d.tag      = r_key[TagW-1:0];
      desc_d.resp     = axi_rsp_i.r.resp;
      desc_d.beats_m1 = run_active_q ? run_beats_m1_q + 1'b1 : '0;
      desc_d.last     = axi_rsp_i.r.last;
      desc_d.user     = run_active_q ? run_user_q : axi_rsp_i.r.user;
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
      run_key_q  <= r_key;
      run_resp_q <= axi_rsp_i.r.resp;
      run_user_q <= axi_rsp_i.r.user;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queues
  // ------------------------------------------------------------------------------------------
  logic [$clog2(BeatDepth+1)-1:0] unused_beat_queue_level;

  ori_fifo #(
      .Depth (BeatDepth),
      .data_t(logic [DataW-1:0])
  ) u_beat_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(r_fire),
      .wr_ready_o(beat_ready),
      .wr_data_i (axi_rsp_i.r.data),
      .rd_valid_o(beat_q_valid),
      .rd_ready_i(beat_pop_i),
      .rd_data_o (beat_data_o),
      .level_o   (unused_beat_queue_level)
  );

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

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.ar_ready, axi_rsp_i.w_ready, axi_rsp_i.b,
                        axi_rsp_i.b_valid, axi_rsp_i.r.id};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(BeatPopWhenValid, beat_pop_i |-> beat_q_valid, clk_i, rst_ni)
  `ORI_ASSERT(RunInBurst, (r_fire && run_active_q && run_beats_m1_q == FullM1) |-> axi_rsp_i.r.last,
              clk_i, rst_ni)
  // ID bits above {source, tag}, where the ID has any, are driven zero by the SI.
  if (KeyW < IdW) begin : g_id_upper_chk
    `ORI_ASSERT(RIdUpperZero, axi_rsp_i.r_valid |-> (axi_rsp_i.r.id[IdW-1:KeyW] == '0), clk_i,
                rst_ni)
  end
  `ORI_ASSERT(CloseOnePerCycle, !(close_change && close_last), clk_i, rst_ni)

endmodule
