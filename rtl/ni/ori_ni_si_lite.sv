// ori_ni_si_lite: AXI4 to AXI4-Lite conversion at the subordinate interface (Lite = 1).
// Each AW or AR burst of the core is split into len + 1 single transfers with the INCR, WRAP
// or FIXED address sequence (next address within the 4 KiB page: an INCR burst never crosses
// it, a WRAP region is at most 2 KiB). W beats pass one to one. Order is kept with one FIFO of
// {ID = source and tag, len} per direction, filled as a burst is taken: AXI4-Lite answers in
// order. A write burst gets one B with the worst response of its transfers (DECERR over SLVERR
// over OKAY); a read burst gets each R beat with its response, RLAST on beat len + 1.
// EXOKAY is never returned: an exclusive access (AxLOCK) is answered OKAY, which tells the
// manager that it failed. Fields AXI4-Lite lacks are tied on the Lite port (ID 0, one beat of
// full width, INCR, no lock, cache, QoS, region or user) and ignored on its responses.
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
    // AXI4 side (the SI core)
    input  axi_req_t core_req_i,
    output axi_rsp_t core_rsp_o,
    // AXI4-Lite manager port
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned BeatsW = ori_pkg::BeatsW;
  localparam int unsigned StrbW = Cfg.axi_data_w / 8;
  localparam int unsigned PageW = 12;  // 4 KiB
  localparam int unsigned OrderDepth = Cfg.si_outstanding;
  localparam logic [2:0] FullSize = 3'($clog2(StrbW));

  `ORI_ASSERT_INIT(AddrHoldsPage, AddrW > PageW)

  typedef struct packed {
    logic [IdW-1:0]    id;
    logic [BeatsW-1:0] len;
  } order_t;

  // Burst in progress of one direction: current address and transfer count.
  typedef struct packed {
    logic [AddrW-1:0]  addr;
    logic [BeatsW-1:0] len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [2:0]        prot;
  } split_t;

  // Address of the next transfer of a burst (AXI4 address sequence), within the 4 KiB page.
  function automatic logic [AddrW-1:0] next_addr(input logic [AddrW-1:0] addr,
                                                 input logic [BeatsW-1:0] len,
                                                 input logic [2:0] size, input logic [1:0] burst);
    logic [PageW-1:0] step;
    logic [PageW-1:0] wrap_mask;
    logic [PageW-1:0] incr;
    logic [PageW-1:0] low;
    step      = PageW'(1) << size;
    wrap_mask = ((PageW'(len) + PageW'(1)) << size) - PageW'(1);
    incr      = (addr[PageW-1:0] & ~(step - PageW'(1))) + step;
    unique case (burst)
      ori_pkg::AxiBurstFixed: low = addr[PageW-1:0];
      ori_pkg::AxiBurstWrap:  low = (addr[PageW-1:0] & ~wrap_mask) | (incr & wrap_mask);
      default:                low = incr;
    endcase
    return {addr[AddrW-1:PageW], low};
  endfunction

  function automatic logic [1:0] resp_rank(input logic [1:0] resp);
    logic [1:0] rank;
    unique case (resp)
      ori_pkg::AxiRespDecerr: rank = 2'd2;
      ori_pkg::AxiRespSlverr: rank = 2'd1;
      default:                rank = 2'd0;  // OKAY, and EXOKAY taken as OKAY
    endcase
    return rank;
  endfunction

  function automatic logic [1:0] resp_worst(input logic [1:0] a, input logic [1:0] b);
    logic [1:0] result;
    result = (resp_rank(b) > resp_rank(a)) ? b : a;
    if (result == ori_pkg::AxiRespExokay) result = ori_pkg::AxiRespOkay;
    return result;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Split state per direction
  // ------------------------------------------------------------------------------------------
  logic                aw_busy_d;
  logic                aw_busy_q;
  split_t              aw_cur_d;
  split_t              aw_cur_q;
  logic   [BeatsW-1:0] aw_cnt_d;
  logic   [BeatsW-1:0] aw_cnt_q;
  logic                aw_take;
  logic                aw_sub_fire;
  logic                aw_done;
  logic                ar_busy_d;
  logic                ar_busy_q;
  split_t              ar_cur_d;
  split_t              ar_cur_q;
  logic   [BeatsW-1:0] ar_cnt_d;
  logic   [BeatsW-1:0] ar_cnt_q;
  logic                ar_take;
  logic                ar_sub_fire;
  logic                ar_done;
  logic                word_wr_ready;
  logic                word_valid;
  order_t              word_front;
  logic                word_pop;
  logic                rord_wr_ready;
  logic                rord_valid;
  order_t              rord_front;
  logic                rord_pop;
  logic   [BeatsW-1:0] b_cnt_d;
  logic   [BeatsW-1:0] b_cnt_q;
  logic   [       1:0] b_worst_d;
  logic   [       1:0] b_worst_q;
  logic                b_final;
  logic                b_sub_fire;
  logic   [BeatsW-1:0] r_cnt_d;
  logic   [BeatsW-1:0] r_cnt_q;
  logic                r_sub_fire;

  assign aw_sub_fire = aw_busy_q && axi_rsp_i.aw_ready;
  assign aw_done     = aw_sub_fire && (aw_cnt_q == aw_cur_q.len);
  assign aw_take     = core_req_i.aw_valid && core_rsp_o.aw_ready;
  assign ar_sub_fire = ar_busy_q && axi_rsp_i.ar_ready;
  assign ar_done     = ar_sub_fire && (ar_cnt_q == ar_cur_q.len);
  assign ar_take     = core_req_i.ar_valid && core_rsp_o.ar_ready;

  always_comb begin : aw_split_next
    aw_busy_d = aw_busy_q;
    aw_cur_d  = aw_cur_q;
    aw_cnt_d  = aw_cnt_q;
    if (aw_take) begin
      aw_busy_d = 1'b1;
      aw_cnt_d = '0;
      aw_cur_d = '{
          addr: core_req_i.aw.addr,
          len: core_req_i.aw.len[BeatsW-1:0],
          size: core_req_i.aw.size,
          burst: core_req_i.aw.burst,
          prot: core_req_i.aw.prot
      };
    end else if (aw_done) begin
      aw_busy_d = 1'b0;
    end else if (aw_sub_fire) begin
      aw_cnt_d      = aw_cnt_q + 1'b1;
      aw_cur_d.addr = next_addr(aw_cur_q.addr, aw_cur_q.len, aw_cur_q.size, aw_cur_q.burst);
    end
  end

  always_comb begin : ar_split_next
    ar_busy_d = ar_busy_q;
    ar_cur_d  = ar_cur_q;
    ar_cnt_d  = ar_cnt_q;
    if (ar_take) begin
      ar_busy_d = 1'b1;
      ar_cnt_d = '0;
      ar_cur_d = '{
          addr: core_req_i.ar.addr,
          len: core_req_i.ar.len[BeatsW-1:0],
          size: core_req_i.ar.size,
          burst: core_req_i.ar.burst,
          prot: core_req_i.ar.prot
      };
    end else if (ar_done) begin
      ar_busy_d = 1'b0;
    end else if (ar_sub_fire) begin
      ar_cnt_d      = ar_cnt_q + 1'b1;
      ar_cur_d.addr = next_addr(ar_cur_q.addr, ar_cur_q.len, ar_cur_q.size, ar_cur_q.burst);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response combination
  // ------------------------------------------------------------------------------------------
  assign b_final    = (b_cnt_q == word_front.len);
  assign b_sub_fire = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign word_pop   = b_sub_fire && b_final;
  assign r_sub_fire = axi_rsp_i.r_valid && axi_req_o.r_ready;
  assign rord_pop   = r_sub_fire && (r_cnt_q == rord_front.len);

  always_comb begin : rsp_cnt_next
    b_cnt_d   = b_cnt_q;
    b_worst_d = b_worst_q;
    r_cnt_d   = r_cnt_q;
    if (word_pop) begin
      b_cnt_d   = '0;
      b_worst_d = ori_pkg::AxiRespOkay;
    end else if (b_sub_fire) begin
      b_cnt_d   = b_cnt_q + 1'b1;
      b_worst_d = resp_worst(b_worst_q, axi_rsp_i.b.resp);
    end
    if (rord_pop) r_cnt_d = '0;
    else if (r_sub_fire) r_cnt_d = r_cnt_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      aw_busy_q <= 1'b0;
      aw_cnt_q  <= '0;
      ar_busy_q <= 1'b0;
      ar_cnt_q  <= '0;
      b_cnt_q   <= '0;
      b_worst_q <= ori_pkg::AxiRespOkay;
      r_cnt_q   <= '0;
    end else begin
      aw_busy_q <= aw_busy_d;
      aw_cnt_q  <= aw_cnt_d;
      ar_busy_q <= ar_busy_d;
      ar_cnt_q  <= ar_cnt_d;
      b_cnt_q   <= b_cnt_d;
      b_worst_q <= b_worst_d;
      r_cnt_q   <= r_cnt_d;
    end
  end

  // Current transfer of each direction (datapath, written on a take or a transfer).
  always_ff @(posedge clk_i) begin : cur_reg
    if (aw_take || aw_sub_fire) aw_cur_q <= aw_cur_d;
    if (ar_take || ar_sub_fire) ar_cur_q <= ar_cur_d;
  end

  // ------------------------------------------------------------------------------------------
  // Order FIFOs
  // ------------------------------------------------------------------------------------------
  order_t word_push;
  order_t rord_push;

  assign word_push = '{id: core_req_i.aw.id, len: core_req_i.aw.len[BeatsW-1:0]};
  assign rord_push = '{id: core_req_i.ar.id, len: core_req_i.ar.len[BeatsW-1:0]};

  logic [$clog2(OrderDepth+1)-1:0] unused_w_order_level;

  ori_fifo #(
      .Depth (OrderDepth),
      .data_t(order_t)
  ) u_w_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(aw_take),
      .wr_ready_o(word_wr_ready),
      .wr_data_i (word_push),
      .rd_valid_o(word_valid),
      .rd_ready_i(word_pop),
      .rd_data_o (word_front),
      .level_o   (unused_w_order_level)
  );

  logic [$clog2(OrderDepth+1)-1:0] unused_r_order_level;

  ori_fifo #(
      .Depth (OrderDepth),
      .data_t(order_t)
  ) u_r_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(ar_take),
      .wr_ready_o(rord_wr_ready),
      .wr_data_i (rord_push),
      .rd_valid_o(rord_valid),
      .rd_ready_i(rord_pop),
      .rd_data_o (rord_front),
      .level_o   (unused_r_order_level)
  );

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite port
  // ------------------------------------------------------------------------------------------
  always_comb begin : lite_req_build
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_busy_q;
    axi_req_o.aw.addr  = aw_cur_q.addr;
    axi_req_o.aw.size  = FullSize;
    axi_req_o.aw.burst = ori_pkg::AxiBurstIncr;
    axi_req_o.aw.prot  = aw_cur_q.prot;
    axi_req_o.w_valid  = core_req_i.w_valid;
    axi_req_o.w.data   = core_req_i.w.data;
    axi_req_o.w.strb   = core_req_i.w.strb;
    axi_req_o.w.last   = 1'b1;
    axi_req_o.b_ready  = word_valid && (!b_final || core_req_i.b_ready);
    axi_req_o.ar_valid = ar_busy_q;
    axi_req_o.ar.addr  = ar_cur_q.addr;
    axi_req_o.ar.size  = FullSize;
    axi_req_o.ar.burst = ori_pkg::AxiBurstIncr;
    axi_req_o.ar.prot  = ar_cur_q.prot;
    axi_req_o.r_ready  = rord_valid && core_req_i.r_ready;
  end

  // ------------------------------------------------------------------------------------------
  // AXI4 side
  // ------------------------------------------------------------------------------------------
  always_comb begin : core_rsp_build
    core_rsp_o          = '0;
    core_rsp_o.aw_ready = (!aw_busy_q || aw_done) && word_wr_ready;
    core_rsp_o.ar_ready = (!ar_busy_q || ar_done) && rord_wr_ready;
    core_rsp_o.w_ready  = axi_rsp_i.w_ready;
    core_rsp_o.b_valid  = axi_rsp_i.b_valid && word_valid && b_final;
    core_rsp_o.b.id     = word_front.id;
    core_rsp_o.b.resp   = resp_worst(b_worst_q, axi_rsp_i.b.resp);
    core_rsp_o.r_valid  = axi_rsp_i.r_valid && rord_valid;
    core_rsp_o.r.id     = rord_front.id;
    core_rsp_o.r.data   = axi_rsp_i.r.data;
    core_rsp_o.r.resp   = resp_worst(ori_pkg::AxiRespOkay, axi_rsp_i.r.resp);
    core_rsp_o.r.last   = (r_cnt_q == rord_front.len);
  end

  logic unused_fields;
  assign unused_fields = ^{core_req_i.aw.len[7:BeatsW], core_req_i.aw.lock, core_req_i.aw.cache,
                           core_req_i.aw.qos, core_req_i.aw.region, core_req_i.aw.user,
                           core_req_i.w.last, core_req_i.w.user, core_req_i.ar.len[7:BeatsW],
                           core_req_i.ar.lock, core_req_i.ar.cache, core_req_i.ar.qos,
                           core_req_i.ar.region, core_req_i.ar.user, axi_rsp_i.b.id,
                           axi_rsp_i.b.user, axi_rsp_i.r.id, axi_rsp_i.r.last, axi_rsp_i.r.user};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AwLenInRange, core_req_i.aw_valid |-> (core_req_i.aw.len[7:BeatsW] == '0), clk_i,
              rst_ni)
  `ORI_ASSERT(ArLenInRange, core_req_i.ar_valid |-> (core_req_i.ar.len[7:BeatsW] == '0), clk_i,
              rst_ni)
  `ORI_ASSERT(BHasOrder, axi_rsp_i.b_valid |-> word_valid, clk_i, rst_ni)
  `ORI_ASSERT(RHasOrder, axi_rsp_i.r_valid |-> rord_valid, clk_i, rst_ni)
  `ORI_ASSERT(LiteAwStable, (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> $stable(axi_req_o.aw),
              clk_i, rst_ni)
  `ORI_ASSERT(LiteArStable, (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> $stable(axi_req_o.ar),
              clk_i, rst_ni)

endmodule
