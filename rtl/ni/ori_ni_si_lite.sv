// ori_ni_si_lite: AXI4 to AXI4-Lite conversion at the subordinate interface (Lite = 1).
// Each AW or AR burst of the core is split into len + 1 single transfers by one
// ori_ni_si_lite_split per direction, which also keeps the order FIFO of {ID = source and tag,
// len} (AXI4-Lite answers in order) and holds at most Cfg.si_outstanding transfers outstanding
// at the Lite port per direction. W beats pass one to one. A write burst gets one B with the
// worst response of its transfers (DECERR over SLVERR over OKAY); a read burst gets each R beat
// with its response, RLAST on beat len + 1.
// EXOKAY is never returned: an exclusive access (AxLOCK) is answered OKAY, which tells the
// manager that it failed. Fields AXI4-Lite lacks are tied on the Lite port (ID 0, one beat of
// full width, INCR, no lock, cache, QoS, region or user) and ignored on its responses.
// flush_i (the fence) holds the conversion in its reset state: no transfer offered, BREADY and
// RREADY high toward the Lite port (the subordinate's late responses are dropped).
// Latency: a burst taken in t issues its first transfer in t+1, then one per cycle; the next
// burst is taken in the cycle of the previous one's last transfer. B and R are combinational.
`include "ori_assert.svh"

module ori_ni_si_lite #(
    parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter type           axi_req_t = logic,
    parameter type           axi_rsp_t = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // Fence: return to and hold the reset state
    input  logic     flush_i,
    // AXI4 side (the SI core)
    input  axi_req_t core_req_i,
    output axi_rsp_t core_rsp_o,
    // AXI4-Lite manager port
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    // Nothing in flight (for idle_o)
    output logic     idle_o
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned RespW = ori_pkg::AxiRespW;
  localparam int unsigned ProtW = ori_pkg::AxiProtW;
  localparam int unsigned StrbW = Cfg.axi_data_w / 8;
  localparam logic [ori_pkg::AxiSizeW-1:0] FullSize = ori_pkg::AxiSizeW'($clog2(StrbW));

  typedef type (core_req_i.aw) aw_chan_t;
  typedef type (core_req_i.ar) ar_chan_t;

  function automatic logic [1:0] resp_rank(input logic [RespW-1:0] resp);
    logic [1:0] rank;
    unique case (resp)
      ori_pkg::AxiRespDecerr: rank = 2'd2;
      ori_pkg::AxiRespSlverr: rank = 2'd1;
      default:                rank = 2'd0;  // OKAY, and EXOKAY taken as OKAY
    endcase
    return rank;
  endfunction

  function automatic logic [RespW-1:0] resp_worst(input logic [RespW-1:0] a,
                                                  input logic [RespW-1:0] b);
    logic [RespW-1:0] result;
    result = (resp_rank(b) > resp_rank(a)) ? b : a;
    if (result == ori_pkg::AxiRespExokay) result = ori_pkg::AxiRespOkay;
    return result;
  endfunction

  logic              aw_ready;
  logic              aw_valid;
  logic [ AddrW-1:0] aw_addr;
  logic [ ProtW-1:0] aw_prot;
  logic              ar_ready;
  logic              ar_valid;
  logic [ AddrW-1:0] ar_addr;
  logic [ ProtW-1:0] ar_prot;
  logic              word_valid;
  logic [   IdW-1:0] word_id;
  logic [BeatsW-1:0] word_len;
  logic              word_pop;
  logic              rord_valid;
  logic [   IdW-1:0] rord_id;
  logic [BeatsW-1:0] rord_len;
  logic              rord_pop;
  logic [BeatsW-1:0] b_cnt_d;
  logic [BeatsW-1:0] b_cnt_q;
  logic [ RespW-1:0] b_worst_d;
  logic [ RespW-1:0] b_worst_q;
  logic              b_final;
  logic              b_sub_fire;
  logic [BeatsW-1:0] r_cnt_d;
  logic [BeatsW-1:0] r_cnt_q;
  logic              r_sub_fire;
  logic              aw_idle;
  logic              ar_idle;

  // ------------------------------------------------------------------------------------------
  // Splitters, one per direction
  // ------------------------------------------------------------------------------------------
  ori_ni_si_lite_split #(
      .Cfg      (Cfg),
      .ax_chan_t(aw_chan_t)
  ) u_aw_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (flush_i),
      .ax_valid_i  (core_req_i.aw_valid),
      .ax_ready_o  (aw_ready),
      .ax_i        (core_req_i.aw),
      .lite_valid_o(aw_valid),
      .lite_ready_i(axi_rsp_i.aw_ready),
      .lite_addr_o (aw_addr),
      .lite_prot_o (aw_prot),
      .rsp_done_i  (b_sub_fire),
      .ord_valid_o (word_valid),
      .ord_id_o    (word_id),
      .ord_len_o   (word_len),
      .ord_pop_i   (word_pop),
      .idle_o      (aw_idle)
  );

  ori_ni_si_lite_split #(
      .Cfg      (Cfg),
      .ax_chan_t(ar_chan_t)
  ) u_ar_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clr_i       (flush_i),
      .ax_valid_i  (core_req_i.ar_valid),
      .ax_ready_o  (ar_ready),
      .ax_i        (core_req_i.ar),
      .lite_valid_o(ar_valid),
      .lite_ready_i(axi_rsp_i.ar_ready),
      .lite_addr_o (ar_addr),
      .lite_prot_o (ar_prot),
      .rsp_done_i  (r_sub_fire),
      .ord_valid_o (rord_valid),
      .ord_id_o    (rord_id),
      .ord_len_o   (rord_len),
      .ord_pop_i   (rord_pop),
      .idle_o      (ar_idle)
  );

  assign idle_o     = aw_idle && ar_idle;

  // ------------------------------------------------------------------------------------------
  // Response combination
  // ------------------------------------------------------------------------------------------
  assign b_final    = (b_cnt_q == word_len);
  assign b_sub_fire = axi_rsp_i.b_valid && axi_req_o.b_ready && !flush_i;
  assign word_pop   = b_sub_fire && b_final;
  assign r_sub_fire = axi_rsp_i.r_valid && axi_req_o.r_ready && !flush_i;
  assign rord_pop   = r_sub_fire && (r_cnt_q == rord_len);

  always_comb begin : rsp_cnt_next
    b_cnt_d   = b_cnt_q;
    b_worst_d = b_worst_q;
    r_cnt_d   = r_cnt_q;
    if (flush_i || word_pop) begin
      b_cnt_d   = '0;
      b_worst_d = ori_pkg::AxiRespOkay;
    end else if (b_sub_fire) begin
      b_cnt_d   = b_cnt_q + 1'b1;
      b_worst_d = resp_worst(b_worst_q, axi_rsp_i.b.resp);
    end
    if (flush_i || rord_pop) r_cnt_d = '0;
    else if (r_sub_fire) r_cnt_d = r_cnt_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      b_cnt_q   <= '0;
      b_worst_q <= ori_pkg::AxiRespOkay;
      r_cnt_q   <= '0;
    end else begin
      b_cnt_q   <= b_cnt_d;
      b_worst_q <= b_worst_d;
      r_cnt_q   <= r_cnt_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite port
  // ------------------------------------------------------------------------------------------
  always_comb begin : lite_req_build
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.addr  = aw_addr;
    axi_req_o.aw.size  = FullSize;
    axi_req_o.aw.burst = ori_pkg::AxiBurstIncr;
    axi_req_o.aw.prot  = aw_prot;
    axi_req_o.w_valid  = core_req_i.w_valid && !flush_i;
    axi_req_o.w.data   = core_req_i.w.data;
    axi_req_o.w.strb   = core_req_i.w.strb;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.b_ready  = flush_i || (word_valid && (!b_final || core_req_i.b_ready));
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.size  = FullSize;
    axi_req_o.ar.burst = ori_pkg::AxiBurstIncr;
    axi_req_o.ar.prot  = ar_prot;
    axi_req_o.r_ready  = flush_i || (rord_valid && core_req_i.r_ready);
  end

  // ------------------------------------------------------------------------------------------
  // AXI4 side
  // ------------------------------------------------------------------------------------------
  always_comb begin : core_rsp_build
    core_rsp_o          = '0;
    core_rsp_o.aw_ready = aw_ready;
    core_rsp_o.ar_ready = ar_ready;
    core_rsp_o.w_ready  = axi_rsp_i.w_ready && !flush_i;
    core_rsp_o.b_valid  = axi_rsp_i.b_valid && word_valid && b_final && !flush_i;
    core_rsp_o.b.id     = word_id;
    core_rsp_o.b.resp   = resp_worst(b_worst_q, axi_rsp_i.b.resp);
    core_rsp_o.r_valid  = axi_rsp_i.r_valid && rord_valid && !flush_i;
    core_rsp_o.r.id     = rord_id;
    core_rsp_o.r.data   = axi_rsp_i.r.data;
    core_rsp_o.r.resp   = resp_worst(ori_pkg::AxiRespOkay, axi_rsp_i.r.resp);
    core_rsp_o.r.last   = (r_cnt_q == rord_len);
  end

  logic unused_fields;
  assign unused_fields = ^{core_req_i.w.last, core_req_i.w.user, axi_rsp_i.b.id, axi_rsp_i.b.user,
                           axi_rsp_i.r.id, axi_rsp_i.r.last, axi_rsp_i.r.user,
                           core_req_i.w.poison, core_req_i.w.datachk, axi_rsp_i.r.poison,
                           axi_rsp_i.r.datachk};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  // A Lite subordinate answers only transfers it was given (none are outstanding after a fence,
  // once the endpoint is reset).
  `ORI_ASSERT(BHasOrder, (axi_rsp_i.b_valid && !flush_i) |-> word_valid, clk_i, rst_ni)
  `ORI_ASSERT(RHasOrder, (axi_rsp_i.r_valid && !flush_i) |-> rord_valid, clk_i, rst_ni)
  `ORI_ASSERT(LiteAwStable, (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> (flush_i || $stable
                            (axi_req_o.aw)), clk_i, rst_ni)
  `ORI_ASSERT(LiteArStable, (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> (flush_i || $stable
                            (axi_req_o.ar)), clk_i, rst_ni)

endmodule
