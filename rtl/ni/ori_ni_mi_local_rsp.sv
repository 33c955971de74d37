// ori_ni_mi_local_rsp: local responder of the manager interface, for requests that never enter
// the network (address decode miss: DECERR; illegal burst: SLVERR) and for the
// network transactions answered here (SLVERR, ori_ni_mi_timeout: timed out or proved lost).
// Writes: the W packer pushes {slot, tag, resp} with the last W beat of the burst; the B leaves
// in push order. Reads: the issue stage pushes {slot, tag, len, resp}; len + 1 R beats follow,
// each with that response, the last with last_o. An answer pushes a B or a read {slot, tag,
// len} with SLVERR into the same queues; it has priority, and the other pusher of that queue
// sees ready low.
// Ordering against earlier transactions of the same AXI ID is kept by the tag table: a request
// whose (direction, ID) is active toward the network waits at issue until those complete, so a
// local response never overtakes them; a timeout answers the oldest transaction of its tag.
// Handshakes: valid/ready on every port; the queues take two entries each (ready is the
// registered not-full flag, and the timeout valid is a register). Latency: a response pushed
// in cycle t is offered in cycle t+1.
`include "ori_assert.svh"

module ori_ni_mi_local_rsp #(
    parameter  int unsigned SlotW = 4,
    localparam int unsigned TagW  = ori_pkg::TagW,
    localparam int unsigned LenW  = ori_pkg::AxiLenW,
    localparam int unsigned RespW = ori_pkg::AxiRespW
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Local read requests from the issue stage
    input  logic             ar_valid_i,
    output logic             ar_ready_o,
    input  logic [SlotW-1:0] ar_slot_i,
    input  logic [ TagW-1:0] ar_tag_i,
    input  logic [ LenW-1:0] ar_len_i,
    input  logic [RespW-1:0] ar_resp_i,
    // Timed-out network transactions (answered SLVERR)
    input  logic             to_valid_i,
    output logic             to_ready_o,
    input  logic             to_read_i,
    input  logic [SlotW-1:0] to_slot_i,
    input  logic [ TagW-1:0] to_tag_i,
    input  logic [ LenW-1:0] to_len_i,
    // Local write responses from the W packer
    input  logic             bp_valid_i,
    output logic             bp_ready_o,
    input  logic [SlotW-1:0] bp_slot_i,
    input  logic [ TagW-1:0] bp_tag_i,
    input  logic [RespW-1:0] bp_resp_i,
    // B toward the response merge
    output logic             b_valid_o,
    input  logic             b_ready_i,
    output logic [SlotW-1:0] b_slot_o,
    output logic [ TagW-1:0] b_tag_o,
    output logic [RespW-1:0] b_resp_o,
    // R beats toward the response merge
    output logic             r_valid_o,
    input  logic             r_ready_i,
    output logic [SlotW-1:0] r_slot_o,
    output logic [ TagW-1:0] r_tag_o,
    output logic [RespW-1:0] r_resp_o,
    output logic             r_last_o,
    output logic             r_resv_o,    // beat of a network read's answer (reserved)
    // Status
    output logic             idle_o       // both queues empty
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned LevelW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [TagW-1:0]  tag;
    logic [LenW-1:0]  len;
    logic [RespW-1:0] resp;
    logic             resv;  // answer of a network read: its beats are reserved
  } lar_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [TagW-1:0]  tag;
    logic [RespW-1:0] resp;
  } lb_t;

  lar_t              ar_wr;
  lar_t              ar_head;
  logic              ar_push;
  logic              ar_q_ready;
  logic              ar_pop;
  logic [LevelW-1:0] ar_level;
  lb_t               b_wr;
  lb_t               b_head;
  logic              b_push;
  logic              b_q_ready;
  logic [LevelW-1:0] b_level;
  logic              to_ar;
  logic              to_b;

  // The timeout takes its queue first; its valid is a register, so the other pushers' ready
  // stays a function of registers.
  assign to_ar      = to_valid_i && to_read_i;
  assign to_b       = to_valid_i && !to_read_i;
  assign to_ready_o = to_read_i ? ar_q_ready : b_q_ready;
  assign ar_ready_o = ar_q_ready && !to_ar;
  assign bp_ready_o = b_q_ready && !to_b;
  assign ar_push    = to_ar || ar_valid_i;
  assign b_push     = to_b || bp_valid_i;

  always_comb begin : queue_input
    ar_wr = '{slot: ar_slot_i, tag: ar_tag_i, len: ar_len_i, resp: ar_resp_i, resv: 1'b0};
    b_wr  = '{slot: bp_slot_i, tag: bp_tag_i, resp: bp_resp_i};
    if (to_ar) begin
      ar_wr = '{
          slot: to_slot_i,
          tag: to_tag_i,
          len: to_len_i,
          resp: ori_pkg::AxiRespSlverr,
          resv: 1'b1
      };
    end
    if (to_b) b_wr = '{slot: to_slot_i, tag: to_tag_i, resp: ori_pkg::AxiRespSlverr};
  end

  ori_fifo #(
      .Depth (QueueDepth),
      .data_t(lar_t)
  ) u_ar_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(ar_push),
      .wr_ready_o(ar_q_ready),
      .wr_data_i (ar_wr),
      .rd_valid_o(r_valid_o),
      .rd_ready_i(ar_pop),
      .rd_data_o (ar_head),
      .level_o   (ar_level)
  );

  ori_fifo #(
      .Depth (QueueDepth),
      .data_t(lb_t)
  ) u_b_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(b_push),
      .wr_ready_o(b_q_ready),
      .wr_data_i (b_wr),
      .rd_valid_o(b_valid_o),
      .rd_ready_i(b_ready_i),
      .rd_data_o (b_head),
      .level_o   (b_level)
  );

  logic unused_level;
  assign unused_level = (^ar_level) ^ (^b_level);

  assign b_slot_o     = b_head.slot;
  assign b_tag_o      = b_head.tag;
  assign b_resp_o     = b_head.resp;

  // ------------------------------------------------------------------------------------------
  // R beat sequence of the read at the queue front
  // ------------------------------------------------------------------------------------------
  logic [LenW-1:0] beat_q;
  logic [LenW-1:0] beat_d;

  assign r_slot_o = ar_head.slot;
  assign r_tag_o  = ar_head.tag;
  assign r_resp_o = ar_head.resp;
  assign r_resv_o = ar_head.resv;
  assign r_last_o = (beat_q == ar_head.len);
  assign ar_pop   = r_valid_o && r_ready_i && r_last_o;
  assign idle_o   = !r_valid_o && !b_valid_o;

  always_comb begin : beat_next
    beat_d = beat_q;
    if (r_valid_o && r_ready_i) beat_d = r_last_o ? '0 : beat_q + LenW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : beat_reg
    if (!rst_ni) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_d;
    end
  end

  `ORI_ASSERT(ArPushWhenReady, ar_valid_i |-> ar_ready_o, clk_i, rst_ni)
  `ORI_ASSERT(BPushWhenReady, bp_valid_i |-> bp_ready_o, clk_i, rst_ni)
  `ORI_ASSERT(BeatWithinBurst, r_valid_o |-> (beat_q <= ar_head.len), clk_i, rst_ni)

endmodule
