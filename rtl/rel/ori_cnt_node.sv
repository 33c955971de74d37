// ori_cnt_node: performance-counter node of one router position (register document,
// "Performance counters", "Counter node"), beside its status-chain stop (offsets 0x800 -
// 0xBFF), on the ungated NoC clock. 32-bit saturating counters (ori_cnt_acc) of the router's
// output-port busy, flit and credit-stall events, its gated cycles, the NI flit port's
// injected and ejected flits per class, the MI's completed reads and writes with latency sum
// and maximum, and the SI's fenced requests; NI_STATUS and the NI_CTRL fence clear.
// Every input is registered on entry, so no unit's path reaches the counter logic; an event
// at an input in cycle t is in its counter from cycle t+2. cnt_ctrl_i (registered here too):
// count while enable and not freeze; clear zeroes everything, the clear cycle's counted
// events counting from zero. Parts that are absent (ports, NI, MI, SI) build no register and
// read 0; their inputs are ignored.
// Node register port: a req pulse is answered one cycle later (ack, err, rdata from a
// register); err without effect for an unmapped or misaligned offset and a write to a
// read-only register. ni_fence_clear_o: a one-cycle pulse from a flop in the ack cycle of a
// write of NI_CTRL bit 0 (SI only).
`include "ori_assert.svh"

module ori_cnt_node #(
    parameter  ori_pkg::cfg_t                         Cfg        = ori_cfg_pkg::EdgeCfg,
    // Port set of the router and the position's NI kind (shape of the position)
    parameter  logic          [ori_pkg::NumPorts-1:0] RtrPortEn  = '1,
    parameter  bit                                    HasNi      = 1'b1,
    parameter  bit                                    HasMi      = 1'b1,
    parameter  bit                                    HasSi      = 1'b0,
    localparam int unsigned                           NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned                           NumClasses = ori_pkg::NumClasses
) (
    // Clock (ungated clk_noc) and reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Counter control from the top's register of ori_cfg's cnt_ctrl_o
    input  ori_pkg::cnt_ctrl_t                 cnt_ctrl_i,
    // Router: per output port events, clock gate suppressed this cycle's edge
    input  ori_pkg::port_perf_t [NumPorts-1:0] rtr_perf_i,
    input  logic                               rtr_gated_i,
    // NI flit port events, MI completions, NI quiesce and fence state
    input  ori_pkg::ni_perf_t                  ni_perf_i,
    input  ori_pkg::mi_perf_t                  mi_perf_i,
    input  ori_pkg::ni_stat_t                  ni_stat_i,
    // SI fence clear, one-cycle pulse (NI_CTRL write)
    output logic                               ni_fence_clear_o,
    // Node register port from the chain stop (offsets 0x800 - 0xBFF)
    input  ori_pkg::node_req_t                 node_req_i,
    output ori_pkg::node_rsp_t                 node_rsp_o
);

  localparam int unsigned ValW = ori_rel_pkg::CntValW;
  localparam int unsigned LatW = ori_pkg::LatW;
  localparam int unsigned DataW = ori_pkg::NodeDataW;
  localparam int unsigned WordW = ori_rel_pkg::CntWordW;
  localparam int unsigned WordLsb = ori_rel_pkg::CntWordLsb;
  localparam int unsigned Items = ori_rel_pkg::CntPortItems;
  localparam int unsigned NumMiWords = 6;  // MI_RD_COUNT .. MI_WR_LAT_MAX
  // Read multiplexer: 64 words (offset[7:2]); the map ends at ori_rel_pkg::CntNumWords.
  localparam int unsigned IdxW = 6;
  localparam int unsigned NumIdx = 1 << IdxW;

  // Words of the map, whether or not their part is present (absent parts read 0).
  function automatic logic [NumIdx-1:0] word_map();
    logic [NumIdx-1:0] m;
    m = '0;
    for (int unsigned w = 0; w < NumPorts * Items; w++) m[w] = 1'b1;
    m[ori_rel_pkg::CntWordGated] = 1'b1;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      m[ori_rel_pkg::CntWordNiInj0+c] = 1'b1;
      m[ori_rel_pkg::CntWordNiEj0+c]  = 1'b1;
    end
    for (int unsigned k = 0; k < NumMiWords; k++) m[ori_rel_pkg::CntWordMiRdCount+k] = 1'b1;
    m[ori_rel_pkg::CntWordNiStatus] = 1'b1;
    m[ori_rel_pkg::CntWordNiFenced] = 1'b1;
    m[ori_rel_pkg::CntWordNiCtrl]   = 1'b1;
    return m;
  endfunction

  localparam logic [NumIdx-1:0] WordMapped = word_map();

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(EndpointIsNi, (!HasMi && !HasSi) || HasNi)
  `ORI_ASSERT_INIT(MiOrSi, !(HasMi && HasSi))
  `ORI_ASSERT_INIT(MapFitsIndex, ori_rel_pkg::CntNumWords <= NumIdx)
  `ORI_ASSERT_INIT(PortWordsBelowGated, NumPorts * Items <= ori_rel_pkg::CntWordGated)
  `ORI_ASSERT_INIT(WordFieldFits, WordLsb + WordW == 10 && DataW == ValW)
  `ORI_ASSERT_INIT(MiWordsContiguous,
                   ori_rel_pkg::CntWordMiWrLatMax == ori_rel_pkg::CntWordMiRdCount + 5)

  // ------------------------------------------------------------------------------------------
  // Control, registered on entry: count, clear
  // ------------------------------------------------------------------------------------------
  ori_pkg::cnt_ctrl_t ctrl_q;
  logic               count;
  logic               clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= cnt_ctrl_i;
    end
  end

  assign count = ctrl_q.enable && !ctrl_q.freeze;
  assign clear = ctrl_q.clear;

  // ------------------------------------------------------------------------------------------
  // Router: per present output port busy, flit and stall counters; gated cycles
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0][Items-1:0][ValW-1:0] port_val;
  logic [    ValW-1:0]                      gated_val;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    if (RtrPortEn[p]) begin : g_present
      ori_pkg::port_perf_t             perf_q;
      logic                [Items-1:0] evt;

      always_ff @(posedge clk_i or negedge rst_ni) begin : perf_reg
        if (!rst_ni) begin
          perf_q <= '0;
        end else begin
          perf_q <= rtr_perf_i[p];
        end
      end

      always_comb begin : evt_map
        evt                            = '0;
        evt[ori_rel_pkg::CntItemBusy]  = perf_q.busy;
        evt[ori_rel_pkg::CntItemFlit]  = perf_q.flit;
        evt[ori_rel_pkg::CntItemStall] = perf_q.stall;
      end

      for (genvar i = 0; i < Items; i++) begin : g_item
        if (i == ori_rel_pkg::CntItemBusy || i == ori_rel_pkg::CntItemFlit ||
            i == ori_rel_pkg::CntItemStall) begin : g_cnt
          ori_cnt_acc #(
              .IncW(1)
          ) u_acc (
              .clk_i (clk_i),
              .rst_ni(rst_ni),
              .clr_i (clear),
              .add_i (count && evt[i]),
              .inc_i (1'b1),
              .cnt_o (port_val[p][i])
          );
        end else begin : g_zero
          assign port_val[p][i] = '0;
          logic unused_evt;
          assign unused_evt = evt[i];
        end
      end
    end else begin : g_absent
      assign port_val[p] = '0;
      logic unused_perf;
      assign unused_perf = ^rtr_perf_i[p];
    end
  end

  logic gated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : gated_reg
    if (!rst_ni) begin
      gated_q <= 1'b0;
    end else begin
      gated_q <= rtr_gated_i;
    end
  end

  ori_cnt_acc #(
      .IncW(1)
  ) u_gated (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .clr_i (clear),
      .add_i (count && gated_q),
      .inc_i (1'b1),
      .cnt_o (gated_val)
  );

  // ------------------------------------------------------------------------------------------
  // NI: flit port counters per class, status, fenced requests (SI), fence clear (SI)
  // ------------------------------------------------------------------------------------------
  logic              [NumClasses-1:0][ValW-1:0] inj_val;
  logic              [NumClasses-1:0][ValW-1:0] ej_val;
  logic              [      ValW-1:0]           status_val;
  logic              [      ValW-1:0]           fenced_val;
  ori_pkg::ni_stat_t                            stat_q;

  if (HasNi) begin : g_ni
    ori_pkg::ni_perf_t ni_perf_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin : ni_reg
      if (!rst_ni) begin
        ni_perf_q <= '0;
        stat_q    <= '0;
      end else begin
        ni_perf_q <= ni_perf_i;
        stat_q    <= ni_stat_i;
      end
    end

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      ori_cnt_acc #(
          .IncW(1)
      ) u_inj (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .clr_i (clear),
          .add_i (count && ni_perf_q.inj[c]),
          .inc_i (1'b1),
          .cnt_o (inj_val[c])
      );

      ori_cnt_acc #(
          .IncW(1)
      ) u_ej (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .clr_i (clear),
          .add_i (count && ni_perf_q.ej[c]),
          .inc_i (1'b1),
          .cnt_o (ej_val[c])
      );
    end

    always_comb begin : status_read
      status_val                                 = '0;
      status_val[ori_rel_pkg::NiStatusQreqBit]   = stat_q.quiesce_req;
      status_val[ori_rel_pkg::NiStatusQackBit]   = stat_q.quiesce_ack;
      status_val[ori_rel_pkg::NiStatusFencedBit] = HasSi && stat_q.fenced;
    end
  end else begin : g_no_ni
    assign stat_q     = '0;
    assign inj_val    = '0;
    assign ej_val     = '0;
    assign status_val = '0;
    logic unused_ni;
    assign unused_ni = ^{ni_perf_i, ni_stat_i};
  end

  // Fence clear: a write of NI_CTRL with its bit set, pulsed from a flop in the ack cycle.
  logic fence_clr_wr;

  if (HasSi) begin : g_si
    logic fence_clr_q;

    ori_cnt_acc #(
        .IncW(1)
    ) u_fenced (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (count && stat_q.fenced_rsp),
        .inc_i (1'b1),
        .cnt_o (fenced_val)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin : fence_clr_reg
      if (!rst_ni) begin
        fence_clr_q <= 1'b0;
      end else begin
        fence_clr_q <= fence_clr_wr;
      end
    end

    assign ni_fence_clear_o = fence_clr_q;
  end else begin : g_no_si
    assign fenced_val       = '0;
    assign ni_fence_clear_o = 1'b0;
    logic unused_si;
    assign unused_si = ^{fence_clr_wr, stat_q.fenced, stat_q.fenced_rsp};
  end

  // ------------------------------------------------------------------------------------------
  // MI: completed reads and writes, latency sums and maxima
  // ------------------------------------------------------------------------------------------
  // In map order: RD_COUNT, RD_LAT_SUM, RD_LAT_MAX, WR_COUNT, WR_LAT_SUM, WR_LAT_MAX.
  logic [NumMiWords-1:0][ValW-1:0] mi_val;

  if (HasMi) begin : g_mi
    logic            rd_done_q;
    logic            wr_done_q;
    logic [LatW-1:0] rd_lat_q;
    logic [LatW-1:0] wr_lat_q;
    logic            rd_add;
    logic            wr_add;
    logic [ValW-1:0] rd_count;
    logic [ValW-1:0] rd_sum;
    logic [ValW-1:0] wr_count;
    logic [ValW-1:0] wr_sum;
    logic [LatW-1:0] rd_max;
    logic [LatW-1:0] wr_max;

    always_ff @(posedge clk_i or negedge rst_ni) begin : done_reg
      if (!rst_ni) begin
        rd_done_q <= 1'b0;
        wr_done_q <= 1'b0;
      end else begin
        rd_done_q <= mi_perf_i.rd_done;
        wr_done_q <= mi_perf_i.wr_done;
      end
    end

    // Latencies: datapath, loaded with their completion, read only with it.
    always_ff @(posedge clk_i) begin : rd_lat_reg
      if (mi_perf_i.rd_done) rd_lat_q <= mi_perf_i.rd_lat;
    end

    always_ff @(posedge clk_i) begin : wr_lat_reg
      if (mi_perf_i.wr_done) wr_lat_q <= mi_perf_i.wr_lat;
    end

    assign rd_add = count && rd_done_q;
    assign wr_add = count && wr_done_q;

    ori_cnt_acc #(
        .IncW(1)
    ) u_rd_count (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (rd_add),
        .inc_i (1'b1),
        .cnt_o (rd_count)
    );

    ori_cnt_acc #(
        .IncW(LatW)
    ) u_rd_sum (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (rd_add),
        .inc_i (rd_lat_q),
        .cnt_o (rd_sum)
    );

    ori_cnt_acc #(
        .IncW(1)
    ) u_wr_count (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (wr_add),
        .inc_i (1'b1),
        .cnt_o (wr_count)
    );

    ori_cnt_acc #(
        .IncW(LatW)
    ) u_wr_sum (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (wr_add),
        .inc_i (wr_lat_q),
        .cnt_o (wr_sum)
    );

    ori_cnt_max u_rd_max (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (rd_add),
        .lat_i (rd_lat_q),
        .max_o (rd_max)
    );

    ori_cnt_max u_wr_max (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .clr_i (clear),
        .add_i (wr_add),
        .lat_i (wr_lat_q),
        .max_o (wr_max)
    );

    assign mi_val = {ValW'(wr_max), wr_sum, wr_count, ValW'(rd_max), rd_sum, rd_count};
  end else begin : g_no_mi
    assign mi_val = '0;
    logic unused_mi;
    assign unused_mi = ^mi_perf_i;
  end

  // ------------------------------------------------------------------------------------------
  // Node register decode. The stop holds addr, write and wdata steady from req to ack.
  // ------------------------------------------------------------------------------------------
  logic [WordW-1:0] acc_word;
  logic [ IdxW-1:0] acc_idx;
  logic             acc_mapped;
  logic             acc_ctrl;
  logic             acc_ok;
  logic             acc_wr;

  assign acc_word = node_req_i.addr[WordLsb+:WordW];
  assign acc_idx  = acc_word[IdxW-1:0];

  always_comb begin : reg_decode
    acc_mapped = (node_req_i.addr[ori_pkg::NodeAddrW-1-:2] == ori_rel_pkg::CntSpace) &&
        (node_req_i.addr[WordLsb-1:0] == '0) && (acc_word[WordW-1:IdxW] == '0) &&
        WordMapped[acc_idx];
    acc_ctrl = (acc_word == WordW'(ori_rel_pkg::CntWordNiCtrl));
    acc_ok = acc_mapped && (!node_req_i.write || acc_ctrl);
    acc_wr = node_req_i.req && node_req_i.write && acc_ok;
  end

  assign fence_clr_wr = acc_wr && acc_ctrl && node_req_i.wdata[ori_rel_pkg::NiCtrlFenceClearBit];

  // ------------------------------------------------------------------------------------------
  // Read data: the words of the map, constant zero for absent parts and unmapped words
  // (NI_CTRL reads 0), selected by the word index.
  // ------------------------------------------------------------------------------------------
  logic [NumIdx-1:0][ValW-1:0] word_val;
  logic [ DataW-1:0]           rdata;

  always_comb begin : word_build
    word_val = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned i = 0; i < Items; i++) word_val[p*Items+i] = port_val[p][i];
    end
    word_val[ori_rel_pkg::CntWordGated] = gated_val;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      word_val[ori_rel_pkg::CntWordNiInj0+c] = inj_val[c];
      word_val[ori_rel_pkg::CntWordNiEj0+c]  = ej_val[c];
    end
    word_val[ori_rel_pkg::CntWordMiRdCount]  = mi_val[0];
    word_val[ori_rel_pkg::CntWordMiRdLatSum] = mi_val[1];
    word_val[ori_rel_pkg::CntWordMiRdLatMax] = mi_val[2];
    word_val[ori_rel_pkg::CntWordMiWrCount]  = mi_val[3];
    word_val[ori_rel_pkg::CntWordMiWrLatSum] = mi_val[4];
    word_val[ori_rel_pkg::CntWordMiWrLatMax] = mi_val[5];
    word_val[ori_rel_pkg::CntWordNiStatus]   = status_val;
    word_val[ori_rel_pkg::CntWordNiFenced]   = fenced_val;
  end

  assign rdata = word_val[acc_idx];

  // ------------------------------------------------------------------------------------------
  // Response register
  // ------------------------------------------------------------------------------------------
  ori_pkg::node_rsp_t rsp_q;
  ori_pkg::node_rsp_t rsp_d;

  always_comb begin : rsp_next
    rsp_d       = '0;
    rsp_d.ack   = node_req_i.req;
    rsp_d.err   = node_req_i.req && !acc_ok;
    rsp_d.rdata = (node_req_i.req && acc_ok && !node_req_i.write) ? rdata : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_reg
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign node_rsp_o = rsp_q;

  logic unused_wdata;
  assign unused_wdata = ^node_req_i.wdata;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_KNOWN(ReqKnown, node_req_i.req, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(CtrlKnown, ctrl_q, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(GatedKnown, gated_q, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(StatKnown, stat_q, clk_i, rst_ni)
  `ORI_ASSERT(AckAfterReq, node_rsp_o.ack == $past(node_req_i.req), clk_i, rst_ni)
  `ORI_ASSERT(FenceClearAfterWrite, ni_fence_clear_o |-> $past(acc_wr && acc_ctrl), clk_i, rst_ni)

endmodule
