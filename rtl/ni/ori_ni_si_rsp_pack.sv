// ori_ni_si_rsp_pack: response packer of the subordinate interface (VC0).
// Between packets a round-robin arbiter picks a B (one flit) or a complete R packet from the R
// buffer; an R packet is then sent whole, head flit and n flits per beat (low part of RDATA
// first), one flit per cycle, since the flit port needs a class's packet as consecutive flits.
// The head of the next packet can follow the tail in the next cycle, so the VC streams with
// no bubble. Destination (node) = the source of the ID.
// Handshakes: inj valid/ready; b_ready_o pops the B queue with its flit; beat_pop_o pops each
// R beat with the flit before its first one (the head flit, or the last flit of the previous
// beat), and beat_data_i, the R buffer's registered read, holds it while its flits are sent;
// desc_ready_o pops the descriptor with the tail.
// Latency: combinational from the B queue or descriptor front to inj_flit_o.
`include "ori_assert.svh"

module ori_ni_si_rsp_pack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    parameter  type           b_rsp_t   = logic,
    parameter  type           r_desc_t  = logic,
    localparam int unsigned   DataW     = Cfg.axi_data_w
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // B responses
    input  logic                 b_valid_i,
    output logic                 b_ready_o,
    input  b_rsp_t               b_i,
    // R packets
    input  logic                 desc_valid_i,
    output logic                 desc_ready_o,
    input  r_desc_t              desc_i,
    input  logic     [DataW-1:0] beat_data_i,    // data of the beat popped last
    input  logic                 beat_poison_i,  // that beat is poisoned (AXI5)
    output logic                 beat_pop_o,
    // VC0 injection
    output logic                 inj_valid_o,
    input  logic                 inj_ready_i,
    output ni_flit_t             inj_flit_o,
    // Between packets (for idle_o)
    output logic                 idle_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned SlotW = ori_pkg::SlotW;
  localparam int unsigned EpochW = ori_pkg::EpochW;
  localparam int unsigned UserW = Cfg.axi_user_w;
  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned FlitsPerBeat = DataW / FlitW;
  localparam int unsigned PartW = ori_pkg::clog2_min1(FlitsPerBeat);
  localparam logic [PartW-1:0] LastPart = PartW'(FlitsPerBeat - 1);
  localparam int unsigned ReqB = 0;
  localparam int unsigned ReqR = 1;

  // Response packet heads (AXI network interface specification, "Packet layouts"), least
  // significant field last. type: 0 B, 1 R.
  typedef struct packed {
    logic [UserW-1:0]  user;
    logic [RespW-1:0]  resp;
    logic [EpochW-1:0] epoch;
    logic [SlotW-1:0]  slot;
    logic [TagW-1:0]   tag;
    logic              is_r;
  } b_flit_t;

  typedef struct packed {
    logic [UserW-1:0]  user;
    logic [BeatsW-1:0] first;
    logic              last;
    logic [BeatsW-1:0] beats_m1;
    logic [RespW-1:0]  resp;
    logic [EpochW-1:0] epoch;
    logic [SlotW-1:0]  slot;
    logic [TagW-1:0]   tag;
    logic              is_r;
  } r_head_t;

  `ORI_ASSERT_INIT(HeadFitsFlit, $bits(r_head_t) <= FlitW)
  `ORI_ASSERT_INIT(DataIsFlitMultiple, DataW == FlitsPerBeat * FlitW)

  typedef enum logic {
    StIdle  = 1'b0,  // between packets: a B flit or an R head
    StRData = 1'b1   // R beat flits
  } state_e;

  state_e                                state_d;
  state_e                                state_q;
  logic    [             1:0]            arb_req;
  logic    [             1:0]            arb_gnt;
  logic                                  arb_idx;
  logic                                  arb_valid;
  logic                                  arb_update;
  logic    [      BeatsW-1:0]            beat_cnt_d;
  logic    [      BeatsW-1:0]            beat_cnt_q;
  logic    [       PartW-1:0]            part_d;
  logic    [       PartW-1:0]            part_q;
  logic                                  fire;
  logic                                  tail;
  logic    [FlitsPerBeat-1:0][FlitW-1:0] beat_parts;
  b_flit_t                               b_flit;
  r_head_t                               r_head;

  assign arb_req[ReqB] = b_valid_i;
  assign arb_req[ReqR] = desc_valid_i;
  assign arb_update    = (state_q == StIdle) && fire;

  ori_rr_arb #(
      .NumReq   (2),
      .NumLevels(1)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .prio_i     ('0),
      .update_i   (arb_update),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  assign b_flit = '{
          user: b_i.user,
          resp: b_i.resp,
          epoch: b_i.epoch,
          slot: b_i.slot,
          tag: b_i.tag,
          is_r: 1'b0
      };
  assign r_head = '{
          user: desc_i.user,
          first: desc_i.first,
          last: desc_i.last,
          beats_m1: desc_i.beats_m1,
          resp: desc_i.resp,
          epoch: desc_i.epoch,
          slot: desc_i.slot,
          tag: desc_i.tag,
          is_r: 1'b1
      };
  assign beat_parts = beat_data_i;
  assign tail = (beat_cnt_q == desc_i.beats_m1) && (part_q == LastPart);

  // ------------------------------------------------------------------------------------------
  // Flit select
  // ------------------------------------------------------------------------------------------
  always_comb begin : flit_build
    inj_valid_o = 1'b0;
    inj_flit_o  = '0;
    if (state_q == StIdle) begin
      inj_valid_o     = arb_valid;
      inj_flit_o.head = 1'b1;
      if (arb_gnt[ReqB]) begin
        inj_flit_o.tail    = 1'b1;
        inj_flit_o.node    = b_i.src;
        inj_flit_o.payload = FlitW'(b_flit);
      end else begin
        inj_flit_o.tail    = 1'b0;
        inj_flit_o.node    = desc_i.src;
        inj_flit_o.payload = FlitW'(r_head);
      end
    end else begin
      inj_valid_o        = 1'b1;
      inj_flit_o.head    = 1'b0;
      inj_flit_o.tail    = tail;
      inj_flit_o.node    = desc_i.src;
      inj_flit_o.payload = beat_parts[part_q];
      // Every flit of a poisoned beat carries the poison (AXI5; 0 otherwise).
      inj_flit_o.poison  = beat_poison_i;
    end
  end

  assign fire = inj_valid_o && inj_ready_i;
  assign b_ready_o = (state_q == StIdle) && arb_gnt[ReqB] && inj_ready_i;
  assign beat_pop_o   = ((state_q == StIdle) && fire && arb_gnt[ReqR]) ||
      ((state_q == StRData) && fire && (part_q == LastPart) && !tail);
  assign desc_ready_o = (state_q == StRData) && fire && tail;

  // ------------------------------------------------------------------------------------------
  // State and counters
  // ------------------------------------------------------------------------------------------
  always_comb begin : state_next
    state_d    = state_q;
    beat_cnt_d = beat_cnt_q;
    part_d     = part_q;
    if (state_q == StIdle) begin
      if (fire && arb_gnt[ReqR]) begin
        state_d    = StRData;
        beat_cnt_d = '0;
        part_d     = '0;
      end
    end else if (fire) begin
      part_d = (part_q == LastPart) ? '0 : part_q + 1'b1;
      if (part_q == LastPart) beat_cnt_d = beat_cnt_q + 1'b1;
      if (tail) state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      state_q    <= StIdle;
      beat_cnt_q <= '0;
      part_q     <= '0;
    end else begin
      state_q    <= state_d;
      beat_cnt_q <= beat_cnt_d;
      part_q     <= part_d;
    end
  end

  assign idle_o = (state_q == StIdle);

  logic unused_arb_idx;
  assign unused_arb_idx = arb_idx;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(DescHeldInPacket, (state_q == StRData) |-> desc_valid_i, clk_i, rst_ni)
  `ORI_ASSERT(InjValidHeld, (inj_valid_o && !inj_ready_i) |=> inj_valid_o, clk_i, rst_ni)
  // Inside an R packet the offered flit holds until taken; between packets the arbiter may
  // switch to a newly arrived request, which is harmless since nothing was taken.
  `ORI_ASSERT(RDataFlitStable, (state_q == StRData && !inj_ready_i) |=> $stable(inj_flit_o), clk_i,
              rst_ni)

endmodule
