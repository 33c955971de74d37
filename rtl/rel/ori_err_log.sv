// ori_err_log: error log node of one router position (reliability document, "Error log
// node", "Summary chain and interrupts", "Error injection"), beside its status-chain stop.
// Events: the router's hdr_err/pl_err per input port, the NI flit port's ejection events (log
// port NumPorts) and the NI's ni_evt_t pulses, registered on entry; counted by
// ori_err_log_cnt, captured by ori_err_log_cap. Injection registers: ori_err_log_inj, driving
// inj_t per router output port and the NI injection port; fire pulses are used in their cycle.
// ERR_STATUS: bits 0 .. 3 write-1-to-clear, bit 4 the link log's flag (link_flag_i).
// Summary chain: summary_o is a register of summary_i OR {group bit node_i, timeout flag,
// error flag}; the group bit is set while ERR_STATUS is nonzero. node_i is the position's
// router index, a strap (quasi-static).
// Node register port (offsets 0x000 - 0x3FF of the stop): a req pulse at 0x200 - 0x3FF is
// answered here one cycle later (ack, err, rdata from a register); 0x000 - 0x1FF is passed
// on to the MI's node register port in the same cycle and the MI's response returned as it
// arrives (HasMi), or answered err one cycle later (no MI). Unmapped offsets, misaligned
// offsets and writes to read-only registers are answered err without effect; a read of
// ERR_CLEAR returns zero. Capture registers read zero while nothing is captured.
`include "ori_assert.svh"

module ori_err_log #(
    parameter  ori_pkg::cfg_t                         Cfg         = ori_cfg_pkg::EdgeCfg,
    // Port set of the router and the position's NI kind (shape of the position)
    parameter  logic          [ori_pkg::NumPorts-1:0] RtrPortEn   = '1,
    parameter  bit                                    HasNi       = 1'b1,
    parameter  bit                                    HasMi       = 1'b1,
    localparam int unsigned                           NumPorts    = ori_pkg::NumPorts,
    localparam int unsigned                           NumLogPorts = ori_rel_pkg::NumLogPorts
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Router index of this position (strap): its group bit of the summary chain
    input  logic               [ori_pkg::MaxNodeW-1:0] node_i,
    // Router events, per input port (ori_pkg::port_e)
    input  ori_pkg::err_evt_t  [         NumPorts-1:0] rtr_hdr_err_i,
    input  ori_pkg::err_evt_t  [         NumPorts-1:0] rtr_pl_err_i,
    // NI flit port ejection events and NI event pulses
    input  ori_pkg::err_evt_t                          ni_hdr_err_i,
    input  ori_pkg::err_evt_t                          ni_pl_err_i,
    input  ori_pkg::ni_evt_t                           ni_evt_i,
    // Summary chain: from the previous node (zero at the first), to the next (or ori_cfg)
    input  ori_rel_pkg::sum_t                          summary_i,
    output ori_rel_pkg::sum_t                          summary_o,
    // The link log of this position has a LINK_STATUS bit set (zero without a link log)
    input  logic                                       link_flag_i,
    // Error injection: router output ports, NI injection port
    output ori_pkg::inj_t      [         NumPorts-1:0] rtr_inj_o,
    input  logic               [         NumPorts-1:0] rtr_inj_fire_i,
    output ori_pkg::inj_t                              ni_inj_o,
    input  logic                                       ni_inj_fire_i,
    // Node register port from the chain stop (offsets 0x000 - 0x3FF)
    input  ori_pkg::node_req_t                         node_req_i,
    output ori_pkg::node_rsp_t                         node_rsp_o,
    // Node register port to the MI (offsets 0x000 - 0x1FF)
    output ori_pkg::node_req_t                         mi_req_o,
    input  ori_pkg::node_rsp_t                         mi_rsp_i
);

  localparam logic [NumLogPorts-1:0] LogPortEn = {HasNi, RtrPortEn};
  localparam int unsigned LogPortNi = ori_rel_pkg::LogPortNi;
  localparam int unsigned LogPortW = ori_rel_pkg::LogPortW;
  localparam int unsigned NumKinds = ori_rel_pkg::NumCntKinds;
  localparam int unsigned NumNiEvt = ori_rel_pkg::NumNiEvt;
  localparam int unsigned CntW = ori_rel_pkg::CntW;
  localparam int unsigned BlockW = ori_rel_pkg::BlockW;
  localparam int unsigned WordW = ori_rel_pkg::WordW;
  localparam int unsigned BlockLsb = ori_rel_pkg::BlockLsb;
  localparam int unsigned WordLsb = ori_rel_pkg::WordLsb;
  localparam int unsigned DataW = ori_pkg::NodeDataW;

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(MiIsNi, !HasMi || HasNi)
  `ORI_ASSERT_INIT(LogPortNiLast, LogPortNi == NumPorts)
  `ORI_ASSERT_INIT(BlockFieldsFit, BlockLsb + BlockW == 10 && WordLsb + WordW == BlockLsb)
  `ORI_ASSERT_INIT(CntKindsFitBlock, NumKinds <= (1 << WordW) && NumNiEvt <= (1 << WordW))
  `ORI_ASSERT_INIT(GroupFitsSummary, (1 << ori_pkg::MaxNodeW) <= ori_pkg::MaxRouters)

  // ------------------------------------------------------------------------------------------
  // Event entry registers: the kind is control state (reset to ErrNone); the event's other
  // fields are datapath, loaded with an event. Absent ports hold ErrNone.
  // ------------------------------------------------------------------------------------------
  ori_pkg::err_evt_t  [NumLogPorts-1:0] hdr_evt_in;
  ori_pkg::err_evt_t  [NumLogPorts-1:0] pl_evt_in;
  ori_pkg::err_evt_t  [NumLogPorts-1:0] hdr_evt_q;
  ori_pkg::err_evt_t  [NumLogPorts-1:0] pl_evt_q;
  ori_pkg::err_type_e [NumLogPorts-1:0] hdr_kind;
  ori_pkg::err_type_e [NumLogPorts-1:0] pl_kind;
  ori_pkg::ni_evt_t                     ni_evt_q;

  assign hdr_evt_in = {ni_hdr_err_i, rtr_hdr_err_i};
  assign pl_evt_in  = {ni_pl_err_i, rtr_pl_err_i};

  for (genvar p = 0; p < NumLogPorts; p++) begin : g_evt_in
    if (LogPortEn[p]) begin : g_present
      ori_pkg::err_type_e hdr_kind_q;
      ori_pkg::err_type_e pl_kind_q;
      ori_pkg::err_evt_t  hdr_data_q;
      ori_pkg::err_evt_t  pl_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin : kind_reg
        if (!rst_ni) begin
          hdr_kind_q <= ori_pkg::ErrNone;
          pl_kind_q  <= ori_pkg::ErrNone;
        end else begin
          hdr_kind_q <= hdr_evt_in[p].kind;
          pl_kind_q  <= pl_evt_in[p].kind;
        end
      end

      always_ff @(posedge clk_i) begin : hdr_data_reg
        if (hdr_evt_in[p].kind != ori_pkg::ErrNone) hdr_data_q <= hdr_evt_in[p];
      end

      always_ff @(posedge clk_i) begin : pl_data_reg
        if (pl_evt_in[p].kind != ori_pkg::ErrNone) pl_data_q <= pl_evt_in[p];
      end

      // The kind comes from the reset register; the data copy's kind is not used.
      always_comb begin : evt_out
        hdr_evt_q[p]      = hdr_data_q;
        hdr_evt_q[p].kind = hdr_kind_q;
        pl_evt_q[p]       = pl_data_q;
        pl_evt_q[p].kind  = pl_kind_q;
      end
    end else begin : g_absent
      assign hdr_evt_q[p] = '0;
      assign pl_evt_q[p]  = '0;

      logic unused_evt;
      assign unused_evt = ^{hdr_evt_in[p], pl_evt_in[p]};
    end
    assign hdr_kind[p] = hdr_evt_q[p].kind;
    assign pl_kind[p]  = pl_evt_q[p].kind;
  end

  if (HasNi) begin : g_ni_evt
    always_ff @(posedge clk_i or negedge rst_ni) begin : ni_evt_reg
      if (!rst_ni) begin
        ni_evt_q <= '0;
      end else begin
        ni_evt_q <= ni_evt_i;
      end
    end
  end else begin : g_no_ni_evt
    assign ni_evt_q = '0;

    logic unused_ni_evt;
    assign unused_ni_evt = ^ni_evt_i;
  end

  // ------------------------------------------------------------------------------------------
  // Node register decode. The stop holds addr, write and wdata steady from req to ack.
  // ------------------------------------------------------------------------------------------
  logic [  BlockW-1:0] acc_block;
  logic [   WordW-1:0] acc_word;
  logic                acc_aligned;
  logic                acc_mi;
  logic                acc_log;
  logic                hit_status;
  logic                hit_clear;
  logic                hit_cap;
  logic                hit_cnt;
  logic                hit_ni_cnt;
  logic                hit_inj;
  logic                acc_mapped;
  logic                acc_writable;
  logic [LogPortW-1:0] cnt_port;
  logic [LogPortW-1:0] inj_port;

  assign acc_block   = node_req_i.addr[BlockLsb+:BlockW];
  assign acc_word    = node_req_i.addr[WordLsb+:WordW];
  assign acc_aligned = (node_req_i.addr[WordLsb-1:0] == '0);
  assign acc_mi      = (node_req_i.addr < ori_rel_pkg::MiLimit);
  assign acc_log     = !acc_mi && (node_req_i.addr < ori_rel_pkg::LogLimit) && acc_aligned;
  // Log port of a counter block (blocks BlockCnt0 .. BlockCnt0 + NumLogPorts - 1) and of an
  // injection block (BlockInj0 ..): a 3-bit difference of constants and address bits.
  assign cnt_port    = LogPortW'(acc_block - ori_rel_pkg::BlockCnt0);
  assign inj_port    = LogPortW'(acc_block - ori_rel_pkg::BlockInj0);

  always_comb begin : reg_decode
    hit_status = acc_log && (acc_block == ori_rel_pkg::BlockCtrl) &&
        (acc_word == ori_rel_pkg::WordStatus);
    hit_clear = acc_log && (acc_block == ori_rel_pkg::BlockCtrl) &&
        (acc_word == ori_rel_pkg::WordClear);
    hit_cap = acc_log && (acc_block == ori_rel_pkg::BlockCtrl) &&
        (acc_word >= ori_rel_pkg::WordCapKind) && (acc_word <= ori_rel_pkg::WordCapNi);
    hit_cnt = acc_log && (acc_block >= ori_rel_pkg::BlockCnt0) &&
        (acc_block < ori_rel_pkg::BlockCnt0 + BlockW'(NumLogPorts)) &&
        (acc_word < WordW'(NumKinds));
    // Every word of the block is an NI event counter when there are 1 << WordW of them.
    hit_ni_cnt = acc_log && (acc_block == ori_rel_pkg::BlockNiCnt) &&
        ((NumNiEvt == (1 << WordW)) || ((WordW + 1)'(acc_word) < (WordW + 1)'(NumNiEvt)));
    hit_inj = acc_log && (acc_block >= ori_rel_pkg::BlockInj0) &&
        (acc_block < ori_rel_pkg::BlockInj0 + BlockW'(NumLogPorts)) &&
        (acc_word < ori_rel_pkg::WordInjPl0 + WordW'(ori_rel_pkg::NumInjPlWords));
    acc_mapped = hit_status || hit_clear || hit_cap || hit_cnt || hit_ni_cnt || hit_inj;
    acc_writable = hit_status || hit_clear || hit_inj;
  end

  logic acc_local;
  logic acc_ok;
  logic acc_wr;
  logic clr_cap;
  logic clr_ovf;
  logic clr_cnt_ovf;
  logic clr_timeout;
  logic clr_cnt;
  logic inj_wr;
  logic status_wr;

  // An access answered here: the log range, and the MI range without an MI.
  assign acc_local   = node_req_i.req && !(acc_mi && HasMi);
  assign acc_ok      = acc_mapped && (!node_req_i.write || acc_writable);
  assign acc_wr      = node_req_i.req && node_req_i.write && acc_ok;
  // ERR_STATUS is write-1-to-clear: each written 1 clears its bit, the others stay.
  assign status_wr   = acc_wr && hit_status;
  assign clr_cap     = status_wr && node_req_i.wdata[ori_rel_pkg::StatusCapBit];
  assign clr_ovf     = status_wr && node_req_i.wdata[ori_rel_pkg::StatusOverflowBit];
  assign clr_cnt_ovf = status_wr && node_req_i.wdata[ori_rel_pkg::StatusCntOvfBit];
  assign clr_timeout = status_wr && node_req_i.wdata[ori_rel_pkg::StatusTimeoutBit];
  assign clr_cnt     = acc_wr && hit_clear && node_req_i.wdata[ori_rel_pkg::ClearCntBit];
  assign inj_wr      = acc_wr && hit_inj;

  // ------------------------------------------------------------------------------------------
  // Counters, capture, injection
  // ------------------------------------------------------------------------------------------
  logic              [NumLogPorts-1:0][NumKinds-1:0][CntW-1:0] cnt;
  logic              [   NumNiEvt-1:0][    CntW-1:0]           ni_cnt;
  logic                                                        cnt_ovf;
  logic                                                        cap_valid;
  logic                                                        cap_overflow;
  logic                                                        cap_timeout;
  ori_rel_pkg::cap_t                                           cap;

  ori_err_log_cnt #(
      .PortEn (LogPortEn),
      .NiEvtEn(HasNi)
  ) u_cnt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_cnt),
      .ovf_clr_i (clr_cnt_ovf),
      .hdr_kind_i(hdr_kind),
      .pl_kind_i (pl_kind),
      .ni_evt_i  (ni_evt_q),
      .cnt_o     (cnt),
      .ni_cnt_o  (ni_cnt),
      .ovf_o     (cnt_ovf)
  );

  ori_err_log_cap u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clr_cap_i    (clr_cap),
      .clr_ovf_i    (clr_ovf),
      .clr_timeout_i(clr_timeout),
      .hdr_evt_i    (hdr_evt_q),
      .pl_evt_i     (pl_evt_q),
      .ni_evt_i     (ni_evt_q),
      .cap_valid_o  (cap_valid),
      .overflow_o   (cap_overflow),
      .timeout_o    (cap_timeout),
      .cap_o        (cap)
  );

  ori_pkg::inj_t [NumLogPorts-1:0] inj;
  logic          [      DataW-1:0] inj_rdata;

  ori_err_log_inj #(
      .Cfg   (Cfg),
      .PortEn(LogPortEn)
  ) u_inj (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_i      (inj_wr),
      .wr_port_i (inj_port),
      .wr_word_i (acc_word),
      .wr_data_i (node_req_i.wdata),
      .rd_port_i (inj_port),
      .rd_word_i (acc_word),
      .rd_data_o (inj_rdata),
      .inj_o     (inj),
      .inj_fire_i({ni_inj_fire_i, rtr_inj_fire_i})
  );

  assign rtr_inj_o = inj[NumPorts-1:0];
  assign ni_inj_o  = inj[LogPortNi];

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------
  logic [DataW-1:0] status_rdata;
  logic [DataW-1:0] cap_rdata;
  logic [DataW-1:0] cnt_rdata;
  logic [DataW-1:0] ni_cnt_rdata;
  logic [DataW-1:0] rdata;

  always_comb begin : status_read
    status_rdata                                 = '0;
    status_rdata[ori_rel_pkg::StatusCapBit]      = cap_valid;
    status_rdata[ori_rel_pkg::StatusOverflowBit] = cap_overflow;
    status_rdata[ori_rel_pkg::StatusCntOvfBit]   = cnt_ovf;
    status_rdata[ori_rel_pkg::StatusTimeoutBit]  = cap_timeout;
    status_rdata[ori_rel_pkg::StatusLinkBit]     = link_flag_i;
  end

  always_comb begin : cap_read
    cap_rdata = '0;
    if (cap_valid) begin
      unique case (acc_word)
        ori_rel_pkg::WordCapKind: begin
          cap_rdata[ori_rel_pkg::CapKindLsb+:$bits(cap.kind)] = cap.kind;
          cap_rdata[ori_rel_pkg::CapPortLsb+:$bits(cap.port)] = cap.port;
          cap_rdata[ori_rel_pkg::CapVcLsb+:$bits(cap.vc)]     = cap.vc;
        end
        ori_rel_pkg::WordCapInfo: begin
          cap_rdata[ori_rel_pkg::CapSyndLsb+:$bits(cap.syndrome)] = cap.syndrome;
          cap_rdata[ori_rel_pkg::CapSrcLsb+:$bits(cap.src)]       = cap.src;
          cap_rdata[ori_rel_pkg::CapDstLsb+:$bits(cap.dst)]       = cap.dst;
        end
        ori_rel_pkg::WordCapNi: begin
          cap_rdata[$bits(cap.ni)-1:0] = cap.ni;
        end
        default: cap_rdata = '0;
      endcase
    end
  end

  always_comb begin : cnt_read
    cnt_rdata    = '0;
    ni_cnt_rdata = '0;
    for (int unsigned p = 0; p < NumLogPorts; p++) begin
      for (int unsigned k = 0; k < NumKinds; k++) begin
        if ((cnt_port == LogPortW'(p)) && (acc_word == WordW'(k))) begin
          cnt_rdata = DataW'(cnt[p][k]);
        end
      end
    end
    for (int unsigned k = 0; k < NumNiEvt; k++) begin
      if (acc_word == WordW'(k)) ni_cnt_rdata = DataW'(ni_cnt[k]);
    end
  end

  // The hit flags are one-hot0, so the sources are ORed.
  always_comb begin : read_select
    rdata = '0;
    if (hit_status) rdata = rdata | status_rdata;
    if (hit_cap) rdata = rdata | cap_rdata;
    if (hit_cnt) rdata = rdata | cnt_rdata;
    if (hit_ni_cnt) rdata = rdata | ni_cnt_rdata;
    if (hit_inj) rdata = rdata | inj_rdata;
  end

  // ------------------------------------------------------------------------------------------
  // Response register (accesses answered here) and the MI pass-through
  // ------------------------------------------------------------------------------------------
  ori_pkg::node_rsp_t rsp_q;
  ori_pkg::node_rsp_t rsp_d;

  always_comb begin : rsp_next
    rsp_d       = '0;
    rsp_d.ack   = acc_local;
    rsp_d.err   = acc_local && !(acc_ok && !acc_mi);
    rsp_d.rdata = (acc_local && acc_ok && !acc_mi && !node_req_i.write) ? rdata : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_reg
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  if (HasMi) begin : g_mi
    logic mi_pend_q;
    logic mi_pend_d;

    always_comb begin : mi_req_out
      mi_req_o     = node_req_i;
      mi_req_o.req = node_req_i.req && acc_mi;
    end

    always_comb begin : mi_pend_next
      mi_pend_d = mi_pend_q;
      if (mi_req_o.req) mi_pend_d = 1'b1;
      else if (mi_rsp_i.ack) mi_pend_d = 1'b0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : mi_pend_reg
      if (!rst_ni) begin
        mi_pend_q <= 1'b0;
      end else begin
        mi_pend_q <= mi_pend_d;
      end
    end

    // Only the MI's answer to an access passed to it is returned.
    assign node_rsp_o = mi_pend_q ? mi_rsp_i : rsp_q;

    `ORI_ASSERT(MiAckOnlyPending, mi_rsp_i.ack |-> mi_pend_q, clk_i, rst_ni)
    `ORI_ASSERT(NoReqWhileMiPending, node_req_i.req |-> !mi_pend_q, clk_i, rst_ni)
  end else begin : g_no_mi
    assign mi_req_o   = '0;
    assign node_rsp_o = rsp_q;

    logic unused_mi_rsp;
    assign unused_mi_rsp = ^mi_rsp_i;
  end

  // ------------------------------------------------------------------------------------------
  // Summary chain: one register per node, the OR of the incoming word and this node's flags;
  // the group bit of this router index is set while ERR_STATUS is nonzero.
  // ------------------------------------------------------------------------------------------
  logic [ori_pkg::MaxRouters-1:0] group_bit;

  // A decoder of the strap, settled once after reset.
  assign group_bit = ori_pkg::MaxRouters'(1) << node_i;

  ori_rel_pkg::sum_t summary_q;
  ori_rel_pkg::sum_t summary_d;
  logic              err_flag;

  assign err_flag = cap_valid || cap_overflow || cnt_ovf || link_flag_i;

  always_comb begin : summary_next
    summary_d         = summary_i;
    summary_d.error   = summary_i.error || err_flag;
    summary_d.timeout = summary_i.timeout || cap_timeout;
    summary_d.group   = summary_i.group | ((err_flag || cap_timeout) ? group_bit : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : summary_reg
    if (!rst_ni) begin
      summary_q <= '0;
    end else begin
      summary_q <= summary_d;
    end
  end

  assign summary_o = summary_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(HitOnehot, {hit_status, hit_clear, hit_cap, hit_cnt, hit_ni_cnt, hit_inj},
                      clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ReqKnown, node_req_i.req, clk_i, rst_ni)
  `ORI_ASSERT(NodeInRange, 32'(node_i) < ori_pkg::num_routers(Cfg), clk_i, rst_ni)
  `ORI_ASSERT(NodeStable, $stable(node_i), clk_i, rst_ni)

endmodule
