// ori_link_log: link-layer log of one router position (reliability document, "Link-layer
// log"), beside its status-chain stop at node offsets 0xC00 - 0xFFF; built only where the
// configuration has the link layer. Per present log port p (router ports, then the NI flit
// port): receiver events (input port p), sender events and counter events (output port p),
// registered on entry; seven 16-bit saturating counters; the first link error captured with
// overflow; a link-failed flag set by a LinkErrFail event or a rising failed level; the
// control-wire injection registers (ori_link_log_inj).
// LINK_STATUS {failed, counter overflow, overflow, captured} is write-1-to-clear; an event of
// the clear cycle wins. flag_o (LINK_STATUS nonzero) goes to the error log's ERR_STATUS.link
// and error flag. Node register port: a req pulse is answered one cycle later (ack, err,
// rdata from a register). Unmapped or misaligned offsets and writes to read-only registers
// are answered err without effect; a read of LINK_CLEAR returns zero.
// Latency: an event at an input in cycle t is in the counters and flags from cycle t + 2.
`include "ori_assert.svh"

module ori_link_log #(
    parameter  ori_pkg::cfg_t                         Cfg       = ori_cfg_pkg::EdgeCfg,
    // Port set of the router and whether the position has an NI (shape of the position)
    parameter  logic          [ori_pkg::NumPorts-1:0] RtrPortEn = '1,
    parameter  bit                                    HasNi     = 1'b1,
    localparam int unsigned                           NumPorts  = ori_pkg::NumPorts
) (
    // Clock and reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Router link layer, per port: receiver events of input port p, sender events and
    // counter events of output port p
    input  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_rx_evt_i,
    input  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_tx_evt_i,
    input  ori_pkg::link_perf_t [NumPorts-1:0] rtr_perf_i,
    // NI flit port link layer: ejection side (receiver), injection side (sender)
    input  ori_pkg::link_evt_t                 ni_rx_evt_i,
    input  ori_pkg::link_evt_t                 ni_tx_evt_i,
    input  ori_pkg::link_perf_t                ni_perf_i,
    // Control-wire injection and its fire pulses
    output ori_pkg::link_inj_t  [NumPorts-1:0] rtr_inj_o,
    input  logic                [NumPorts-1:0] rtr_inj_fwd_fire_i,
    input  logic                [NumPorts-1:0] rtr_inj_bwd_fire_i,
    output ori_pkg::link_inj_t                 ni_inj_o,
    input  logic                               ni_inj_fwd_fire_i,
    input  logic                               ni_inj_bwd_fire_i,
    // LINK_STATUS is nonzero
    output logic                               flag_o,
    // Node register port from the chain stop (offsets 0xC00 - 0xFFF)
    input  ori_pkg::node_req_t                 node_req_i,
    output ori_pkg::node_rsp_t                 node_rsp_o
);

  localparam int unsigned NumLogPorts = ori_rel_pkg::NumLogPorts;
  localparam logic [NumLogPorts-1:0] LogPortEn = {HasNi, RtrPortEn};
  localparam int unsigned LogPortW = ori_rel_pkg::LogPortW;
  localparam int unsigned NumCnt = ori_rel_pkg::NumLinkCnt;
  localparam int unsigned CntW = ori_rel_pkg::CntW;
  localparam logic [CntW-1:0] CntMax = '1;
  localparam int unsigned BlockW = ori_rel_pkg::BlockW;
  localparam int unsigned WordW = ori_rel_pkg::WordW;
  localparam int unsigned InjBlockW = ori_rel_pkg::LinkInjBlockW;
  localparam int unsigned InjWordW = ori_rel_pkg::LinkInjWordW;
  localparam int unsigned DataW = ori_pkg::NodeDataW;
  localparam int unsigned NumCand = 2 * NumLogPorts;
  localparam int unsigned OnehotFnW = ori_pkg::OnehotFnW;
  localparam int unsigned SeqW = ori_pkg::MaxLinkSeqW;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(LinkLayerPresent, Cfg.link_retry)
  `ORI_ASSERT_INIT(CntFitBlock, NumCnt <= (1 << WordW))
  `ORI_ASSERT_INIT(CandFitFn, NumCand <= OnehotFnW)
  `ORI_ASSERT_INIT(PortsFitFailed, NumLogPorts <= DataW)

  // ------------------------------------------------------------------------------------------
  // Event entry registers: kinds and counter events are control state (reset); sequence
  // numbers are datapath, loaded with an event. Absent ports hold LinkErrNone.
  // ------------------------------------------------------------------------------------------
  ori_pkg::link_evt_t  [NumLogPorts-1:0] rx_evt_in;
  ori_pkg::link_evt_t  [NumLogPorts-1:0] tx_evt_in;
  ori_pkg::link_perf_t [NumLogPorts-1:0] perf_in;
  ori_pkg::link_evt_t  [NumLogPorts-1:0] rx_evt_q;
  ori_pkg::link_evt_t  [NumLogPorts-1:0] tx_evt_q;
  logic                [NumLogPorts-1:0] retry_evt;
  logic                [NumLogPorts-1:0] replay_evt;
  logic                [NumLogPorts-1:0] failed_rise;
  logic                [NumLogPorts-1:0] failed_lvl;

  assign rx_evt_in = {ni_rx_evt_i, rtr_rx_evt_i};
  assign tx_evt_in = {ni_tx_evt_i, rtr_tx_evt_i};
  assign perf_in   = {ni_perf_i, rtr_perf_i};

  for (genvar p = 0; p < NumLogPorts; p++) begin : g_evt_in
    if (LogPortEn[p]) begin : g_present
      ori_pkg::link_err_e               rx_kind_q;
      ori_pkg::link_err_e               tx_kind_q;
      logic                [2*SeqW-1:0] rx_seq_q;
      logic                [2*SeqW-1:0] tx_seq_q;
      ori_pkg::link_perf_t              perf_in_q;
      logic                             failed_prev_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
        if (!rst_ni) begin
          rx_kind_q     <= ori_pkg::LinkErrNone;
          tx_kind_q     <= ori_pkg::LinkErrNone;
          perf_in_q     <= '0;
          failed_prev_q <= 1'b0;
        end else begin
          rx_kind_q     <= rx_evt_in[p].kind;
          tx_kind_q     <= tx_evt_in[p].kind;
          perf_in_q     <= perf_in[p];
          failed_prev_q <= perf_in_q.failed;
        end
      end

      always_ff @(posedge clk_i) begin : rx_seq_reg
        if (rx_evt_in[p].kind != ori_pkg::LinkErrNone) begin
          rx_seq_q <= {rx_evt_in[p].exp_seq, rx_evt_in[p].rcv_seq};
        end
      end

      always_ff @(posedge clk_i) begin : tx_seq_reg
        if (tx_evt_in[p].kind != ori_pkg::LinkErrNone) begin
          tx_seq_q <= {tx_evt_in[p].exp_seq, tx_evt_in[p].rcv_seq};
        end
      end

      always_comb begin : evt_out
        rx_evt_q[p]         = '0;
        rx_evt_q[p].kind    = rx_kind_q;
        rx_evt_q[p].exp_seq = rx_seq_q[SeqW+:SeqW];
        rx_evt_q[p].rcv_seq = rx_seq_q[SeqW-1:0];
        tx_evt_q[p]         = '0;
        tx_evt_q[p].kind    = tx_kind_q;
        tx_evt_q[p].exp_seq = tx_seq_q[SeqW+:SeqW];
        tx_evt_q[p].rcv_seq = tx_seq_q[SeqW-1:0];
      end

      assign retry_evt[p]   = perf_in_q.retry;
      assign replay_evt[p]  = perf_in_q.replay;
      assign failed_lvl[p]  = perf_in_q.failed;
      assign failed_rise[p] = perf_in_q.failed && !failed_prev_q;
    end else begin : g_absent
      assign rx_evt_q[p]    = '0;
      assign tx_evt_q[p]    = '0;
      assign retry_evt[p]   = 1'b0;
      assign replay_evt[p]  = 1'b0;
      assign failed_lvl[p]  = 1'b0;
      assign failed_rise[p] = 1'b0;

      // The zero counter events of an absent port reach no counter.
      logic unused_evt;
      assign unused_evt = ^{rx_evt_in[p], tx_evt_in[p], perf_in[p], retry_evt[p], replay_evt[p]};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Node register decode. The stop holds addr, write and wdata steady from req to ack.
  // ------------------------------------------------------------------------------------------
  logic [   BlockW-1:0] acc_block;
  logic [    WordW-1:0] acc_word;
  logic [InjBlockW-1:0] acc_inj_block;
  logic [ InjWordW-1:0] acc_inj_word;
  logic                 acc_ok_space;
  logic                 hit_status;
  logic                 hit_failed;
  logic                 hit_cap;
  logic                 hit_clear;
  logic                 hit_cnt;
  logic                 hit_inj;
  logic                 acc_mapped;
  logic                 acc_writable;
  logic [ LogPortW-1:0] cnt_port;
  logic [ LogPortW-1:0] inj_port;

  assign acc_block = node_req_i.addr[ori_rel_pkg::BlockLsb+:BlockW];
  assign acc_word = node_req_i.addr[ori_rel_pkg::WordLsb+:WordW];
  assign acc_inj_block = node_req_i.addr[ori_rel_pkg::LinkInjBlockLsb+:InjBlockW];
  assign acc_inj_word = node_req_i.addr[ori_rel_pkg::WordLsb+:InjWordW];
  assign acc_ok_space  = (node_req_i.addr[ori_pkg::NodeAddrW-1-:2] == ori_rel_pkg::LinkSpace) &&
      (node_req_i.addr[ori_rel_pkg::WordLsb-1:0] == '0);
  // Log port of a counter block and of an injection block: differences of constants and
  // address bits.
  assign cnt_port = LogPortW'(acc_block - ori_rel_pkg::LinkBlockCnt0);
  assign inj_port = LogPortW'(acc_inj_block - ori_rel_pkg::LinkBlockInj0);

  always_comb begin : reg_decode
    hit_status = acc_ok_space && (acc_block == ori_rel_pkg::LinkBlockCtrl) &&
        (acc_word == ori_rel_pkg::LinkWordStatus);
    hit_failed = acc_ok_space && (acc_block == ori_rel_pkg::LinkBlockCtrl) &&
        (acc_word == ori_rel_pkg::LinkWordFailed);
    hit_cap = acc_ok_space && (acc_block == ori_rel_pkg::LinkBlockCtrl) &&
        (acc_word == ori_rel_pkg::LinkWordCap);
    hit_clear = acc_ok_space && (acc_block == ori_rel_pkg::LinkBlockCtrl) &&
        (acc_word == ori_rel_pkg::LinkWordClear);
    hit_cnt = acc_ok_space && (acc_block >= ori_rel_pkg::LinkBlockCnt0) &&
        (acc_block < ori_rel_pkg::LinkBlockCnt0 + BlockW'(NumLogPorts)) &&
        (acc_word < WordW'(NumCnt));
    hit_inj = acc_ok_space && (acc_inj_block >= ori_rel_pkg::LinkBlockInj0) &&
        (acc_inj_block < ori_rel_pkg::LinkBlockInj0 + InjBlockW'(NumLogPorts)) &&
        (acc_inj_word <= ori_rel_pkg::LinkWordInjBwd);
    acc_mapped = hit_status || hit_failed || hit_cap || hit_clear || hit_cnt || hit_inj;
    acc_writable = hit_status || hit_clear || hit_inj;
  end

  logic acc_ok;
  logic acc_wr;
  logic status_wr;
  logic clr_cap;
  logic clr_ovf;
  logic clr_cnt_ovf;
  logic clr_failed;
  logic clr_cnt;
  logic inj_wr;

  assign acc_ok      = acc_mapped && (!node_req_i.write || acc_writable);
  assign acc_wr      = node_req_i.req && node_req_i.write && acc_ok;
  assign status_wr   = acc_wr && hit_status;
  assign clr_cap     = status_wr && node_req_i.wdata[ori_rel_pkg::LinkStatusCapBit];
  assign clr_ovf     = status_wr && node_req_i.wdata[ori_rel_pkg::LinkStatusOverflowBit];
  assign clr_cnt_ovf = status_wr && node_req_i.wdata[ori_rel_pkg::LinkStatusCntOvfBit];
  assign clr_failed  = status_wr && node_req_i.wdata[ori_rel_pkg::LinkStatusFailedBit];
  assign clr_cnt     = acc_wr && hit_clear && node_req_i.wdata[ori_rel_pkg::LinkClearCntBit];
  assign inj_wr      = acc_wr && hit_inj;

  // ------------------------------------------------------------------------------------------
  // Counters: one event per counter and cycle at most (one event per side and cycle). A
  // clear zeroes the counter and the event of its cycle counts from zero.
  // ------------------------------------------------------------------------------------------
  logic [NumLogPorts-1:0][NumCnt-1:0][CntW-1:0] cnt;
  logic [NumLogPorts-1:0][NumCnt-1:0]           cnt_sat;

  for (genvar p = 0; p < NumLogPorts; p++) begin : g_cnt_port
    if (LogPortEn[p]) begin : g_present
      logic [NumCnt-1:0] inc;

      always_comb begin : cnt_events
        inc                             = '0;
        inc[ori_rel_pkg::LinkCntCtrl]   = (rx_evt_q[p].kind == ori_pkg::LinkErrCtrl);
        inc[ori_rel_pkg::LinkCntSeq]    = (rx_evt_q[p].kind == ori_pkg::LinkErrSeq);
        inc[ori_rel_pkg::LinkCntHdr]    = (rx_evt_q[p].kind == ori_pkg::LinkErrHdr);
        inc[ori_rel_pkg::LinkCntPl]     = (rx_evt_q[p].kind == ori_pkg::LinkErrPl);
        inc[ori_rel_pkg::LinkCntBwd]    = (tx_evt_q[p].kind == ori_pkg::LinkErrBwd);
        inc[ori_rel_pkg::LinkCntRetry]  = retry_evt[p];
        inc[ori_rel_pkg::LinkCntReplay] = replay_evt[p];
      end

      for (genvar k = 0; k < NumCnt; k++) begin : g_kind
        logic [CntW-1:0] cnt_q;
        logic [CntW-1:0] cnt_d;
        logic            cnt_en;
        logic            at_max;

        // Saturating increment: a counter at the all-ones value keeps it.
        always_comb begin : cnt_next
          at_max = (cnt_q == CntMax);
          cnt_en = clr_cnt || (inc[k] && !at_max);
          cnt_d  = clr_cnt ? CntW'(inc[k]) : cnt_q + CntW'(1);
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
          if (!rst_ni) begin
            cnt_q <= '0;
          end else if (cnt_en) begin
            cnt_q <= cnt_d;
          end
        end

        assign cnt[p][k]     = cnt_q;
        assign cnt_sat[p][k] = at_max;
      end
    end else begin : g_absent
      assign cnt[p]     = '0;
      assign cnt_sat[p] = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Capture: candidates port 0 receiver, port 0 sender, .. last port sender.
  // ------------------------------------------------------------------------------------------
  logic                   [NumCand-1:0] cand;
  ori_rel_pkg::link_cap_t [NumCand-1:0] cand_rec;
  logic                   [NumCand-1:0] first;
  logic                                 any_cand;
  logic                                 many_cand;
  ori_rel_pkg::link_cap_t               first_rec;

  always_comb begin : cand_build
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      cand[2*p]               = (rx_evt_q[p].kind != ori_pkg::LinkErrNone);
      cand[2*p+1]             = (tx_evt_q[p].kind != ori_pkg::LinkErrNone);
      cand_rec[2*p].kind      = rx_evt_q[p].kind;
      cand_rec[2*p].port      = LogPortW'(p);
      cand_rec[2*p].exp_seq   = rx_evt_q[p].exp_seq;
      cand_rec[2*p].rcv_seq   = rx_evt_q[p].rcv_seq;
      cand_rec[2*p+1].kind    = tx_evt_q[p].kind;
      cand_rec[2*p+1].port    = LogPortW'(p);
      cand_rec[2*p+1].exp_seq = tx_evt_q[p].exp_seq;
      cand_rec[2*p+1].rcv_seq = tx_evt_q[p].rcv_seq;
    end
  end

  assign first     = NumCand'(ori_pkg::lowest_onehot(OnehotFnW'(cand)));
  assign any_cand  = (cand != '0);
  assign many_cand = ((cand & ~first) != '0);

  ori_onehot_mux #(
      .NumIn (NumCand),
      .data_t(ori_rel_pkg::link_cap_t)
  ) u_first_mux (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (first),
      .data_i(cand_rec),
      .data_o(first_rec)
  );

  // ------------------------------------------------------------------------------------------
  // LINK_STATUS flags: each clear first, then this cycle's events.
  // ------------------------------------------------------------------------------------------
  logic                   cap_valid_q;
  logic                   cap_valid_kept;
  logic                   overflow_q;
  logic                   cnt_ovf_q;
  logic                   failed_q;
  logic                   fail_evt;
  logic                   sat_any;
  logic                   sat_any_q;
  ori_rel_pkg::link_cap_t cap_q;

  assign cap_valid_kept = cap_valid_q && !clr_cap;
  // Counter overflow: some counter at 0xFFFF and none in the cycle before, as the error log.
  assign sat_any        = (cnt_sat != '0);

  always_comb begin : fail_events
    fail_evt = 1'b0;
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      if ((tx_evt_q[p].kind == ori_pkg::LinkErrFail) || failed_rise[p]) fail_evt = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : flag_reg
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      overflow_q  <= 1'b0;
      cnt_ovf_q   <= 1'b0;
      failed_q    <= 1'b0;
      sat_any_q   <= 1'b0;
    end else begin
      cap_valid_q <= cap_valid_kept || any_cand;
      overflow_q  <= (overflow_q && !clr_ovf) || (cap_valid_kept && any_cand) || many_cand;
      cnt_ovf_q   <= (cnt_ovf_q && !clr_cnt_ovf) || (sat_any && !sat_any_q);
      sat_any_q   <= sat_any;
      failed_q    <= (failed_q && !clr_failed) || fail_evt;
    end
  end

  // Capture record: datapath, loaded with the first candidate when no capture is kept.
  always_ff @(posedge clk_i) begin : cap_reg
    if (any_cand && !cap_valid_kept) cap_q <= first_rec;
  end

  assign flag_o = cap_valid_q || overflow_q || cnt_ovf_q || failed_q;

  // ------------------------------------------------------------------------------------------
  // Injection registers
  // ------------------------------------------------------------------------------------------
  ori_pkg::link_inj_t [NumLogPorts-1:0] inj;
  logic               [      DataW-1:0] inj_rdata;

  ori_link_log_inj #(
      .PortEn(LogPortEn)
  ) u_inj (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_i      (inj_wr),
      .wr_port_i (inj_port),
      .wr_word_i (acc_inj_word),
      .wr_data_i (node_req_i.wdata),
      .rd_port_i (inj_port),
      .rd_word_i (acc_inj_word),
      .rd_data_o (inj_rdata),
      .inj_o     (inj),
      .fwd_fire_i({ni_inj_fwd_fire_i, rtr_inj_fwd_fire_i}),
      .bwd_fire_i({ni_inj_bwd_fire_i, rtr_inj_bwd_fire_i})
  );

  assign rtr_inj_o = inj[NumPorts-1:0];
  assign ni_inj_o  = inj[ori_rel_pkg::LogPortNi];

  // ------------------------------------------------------------------------------------------
  // Read data: an AND-OR of the sources behind the one-hot0 decode.
  // ------------------------------------------------------------------------------------------
  logic [DataW-1:0] status_rdata;
  logic [DataW-1:0] cap_rdata;
  logic [DataW-1:0] cnt_rdata;
  logic [DataW-1:0] rdata;

  always_comb begin : status_read
    status_rdata                                     = '0;
    status_rdata[ori_rel_pkg::LinkStatusCapBit]      = cap_valid_q;
    status_rdata[ori_rel_pkg::LinkStatusOverflowBit] = overflow_q;
    status_rdata[ori_rel_pkg::LinkStatusCntOvfBit]   = cnt_ovf_q;
    status_rdata[ori_rel_pkg::LinkStatusFailedBit]   = failed_q;
  end

  always_comb begin : cap_read
    cap_rdata = '0;
    if (cap_valid_q) begin
      cap_rdata[ori_rel_pkg::LinkCapKindLsb+:$bits(cap_q.kind)] = cap_q.kind;
      cap_rdata[ori_rel_pkg::LinkCapPortLsb+:LogPortW]          = cap_q.port;
      cap_rdata[ori_rel_pkg::LinkCapExpLsb+:SeqW]               = cap_q.exp_seq;
      cap_rdata[ori_rel_pkg::LinkCapRcvLsb+:SeqW]               = cap_q.rcv_seq;
    end
  end

  always_comb begin : cnt_read
    cnt_rdata = '0;
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      for (int unsigned k = 0; k < NumCnt; k++) begin
        if ((cnt_port == LogPortW'(p)) && (acc_word == WordW'(k))) begin
          cnt_rdata = DataW'(cnt[p][k]);
        end
      end
    end
  end

  always_comb begin : read_select
    rdata = '0;
    if (hit_status) rdata = rdata | status_rdata;
    if (hit_failed) rdata = rdata | DataW'(failed_lvl);
    if (hit_cap) rdata = rdata | cap_rdata;
    if (hit_cnt) rdata = rdata | cnt_rdata;
    if (hit_inj) rdata = rdata | inj_rdata;
  end

  // ------------------------------------------------------------------------------------------
  // Response register: every access is answered one cycle after req.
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

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(HitOnehot, {hit_status, hit_failed, hit_cap, hit_clear, hit_cnt, hit_inj},
                      clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(FirstOnehot, first, clk_i, rst_ni)
  `ORI_ASSERT(FirstWithCand, any_cand == (first != '0), clk_i, rst_ni)
  `ORI_ASSERT(AckAfterReq, node_rsp_o.ack == $past(node_req_i.req), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ReqKnown, node_req_i.req, clk_i, rst_ni)

endmodule
