// ori_ni_mi_perf: performance outputs of the manager interface (AXI network interface
// specification, "Performance and status outputs"). A free-running StampW-bit cycle counter
// gives the time stamp of each AR and AW handshake (stamp_o, carried with the request into its
// slot). A read's stamp enters a queue of NumSlots entries when its RLAST beat enters the R
// buffer (the read tokens bound the queue) and leaves it at the RLAST handshake; a write's
// stamp travels in its B entry. At the RLAST or B handshake the elapsed cycles, saturated to
// LatW bits, are registered into perf_o with the done pulse.
// Latency: perf_o pulses one cycle after the handshake. Exact for latencies below 2^StampW.
`include "ori_assert.svh"

module ori_ni_mi_perf #(
    parameter  ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter  int unsigned   StampW = ori_pkg::LatW + 4,
    localparam int unsigned   LatW   = ori_pkg::LatW
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Time stamp of this cycle
    output logic              [StampW-1:0] stamp_o,
    // A read's RLAST beat enters the R buffer, with its slot's stamp
    input  logic                           r_cpl_i,
    input  logic              [StampW-1:0] r_cpl_stamp_i,
    // AXI handshakes: RLAST beat; B with its entry's stamp
    input  logic                           r_last_done_i,
    input  logic                           b_done_i,
    input  logic              [StampW-1:0] b_stamp_i,
    // Performance events
    output ori_pkg::mi_perf_t              perf_o,
    output logic                           idle_o          // no pulse pending
);

  localparam int unsigned NumSlots = Cfg.mi_outstanding;
  localparam logic [LatW-1:0] LatMax = '1;

  `ORI_ASSERT_INIT(StampWider, StampW > LatW)

  logic [StampW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : now_reg
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + StampW'(1);
    end
  end

  assign stamp_o = now_q;

  // ------------------------------------------------------------------------------------------
  // Read stamps, in the order of the RLAST beats in the R buffer
  // ------------------------------------------------------------------------------------------
  logic                          rq_ready;
  logic                          rq_valid;
  logic [            StampW-1:0] rq_stamp;
  logic [$clog2(NumSlots+1)-1:0] rq_level;

  ori_fifo #(
      .Depth (NumSlots),
      .data_t(logic [StampW-1:0])
  ) u_rd_stamps (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(r_cpl_i),
      .wr_ready_o(rq_ready),
      .wr_data_i (r_cpl_stamp_i),
      .rd_valid_o(rq_valid),
      .rd_ready_i(r_last_done_i),
      .rd_data_o (rq_stamp),
      .level_o   (rq_level)
  );

  logic unused_rq_level;
  assign unused_rq_level = ^rq_level;

  // ------------------------------------------------------------------------------------------
  // Elapsed cycles, saturated, registered with the done pulses
  // ------------------------------------------------------------------------------------------
  function automatic logic [LatW-1:0] sat_lat(input logic [StampW-1:0] elapsed);
    return (elapsed > StampW'(LatMax)) ? LatMax : elapsed[LatW-1:0];
  endfunction

  logic              rd_done_q;
  logic              wr_done_q;
  logic [  LatW-1:0] rd_lat_q;
  logic [  LatW-1:0] wr_lat_q;
  logic [StampW-1:0] rd_elapsed;
  logic [StampW-1:0] wr_elapsed;

  assign rd_elapsed = now_q - rq_stamp;
  assign wr_elapsed = now_q - b_stamp_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : done_regs
    if (!rst_ni) begin
      rd_done_q <= 1'b0;
      wr_done_q <= 1'b0;
    end else begin
      rd_done_q <= r_last_done_i;
      wr_done_q <= b_done_i;
    end
  end

  always_ff @(posedge clk_i) begin : lat_regs
    if (r_last_done_i) rd_lat_q <= sat_lat(rd_elapsed);
    if (b_done_i) wr_lat_q <= sat_lat(wr_elapsed);
  end

  always_comb begin : perf_out
    perf_o         = '0;
    perf_o.rd_done = rd_done_q;
    perf_o.rd_lat  = rd_done_q ? rd_lat_q : '0;
    perf_o.wr_done = wr_done_q;
    perf_o.wr_lat  = wr_done_q ? wr_lat_q : '0;
  end

  assign idle_o = !rd_done_q && !wr_done_q;

  `ORI_ASSERT(RdStampPushWhenReady, r_cpl_i |-> rq_ready, clk_i, rst_ni)
  `ORI_ASSERT(RdStampPresent, r_last_done_i |-> rq_valid, clk_i, rst_ni)

endmodule
