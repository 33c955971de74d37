// ori_axi_cdc: clock crossing of one AXI4 interface between its endpoint clock and the NoC
// clock. AW, W and AR pass through an ori_cdc_fifo each from the manager side to the
// subordinate side, B and R back. EpIsManager = 1 (MI): the endpoint is the AXI manager and
// the MI the subordinate; EpIsManager = 0 (SI): the SI is the manager and the endpoint the
// subordinate. The parameter only chooses which clock and reset drive each side.
// Depths: Cfg.cdc_depth on every channel. The burst-deep store-and-forward buffers are the
// network interface's own, in the NoC domain (the MI's W buffer, the SI's R buffer).
// Handshakes: every channel is a plain AXI valid/ready pair; valid and ready outputs are
// registers of the FIFOs. Latency per channel: three to four cycles of the receiving clock
// from the handshake to valid; one beat per cycle of the slower clock.
// Resets: ep_rst_ni and noc_rst_ni are each synchronized into both domains (ori_rst_sync);
// each side of the FIFOs is reset while either is asserted (asynchronous assertion, release
// two edges of its own clock after the later pin reset rises). scan_mode_i passes the pin
// resets through. Quiesce (four-phase, ep_qreq_i or noc_qreq_i): at an MI the endpoint side is
// fenced (AWREADY, ARREADY low; W only for accepted AWs) before noc_qreq_o rises, and the
// acknowledge reaches ep_qack_o once the R and B FIFOs are empty; at an SI request and
// acknowledge only pass through synchronizers (ori_sync).
`include "ori_assert.svh"

module ori_axi_cdc #(
    parameter ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg,
    parameter bit EpIsManager = 1'b1,
    parameter bit Lite = 1'b0,  // AXI4-Lite endpoint: every W beat is last
    // AXI5 poison and data check at this interface; without them the AXI5 fields are zero
    // at the FIFO inputs, so their FIFO bits have constant inputs and synthesis removes them
    parameter bit Axi5 = 1'b0,
    parameter type aw_chan_t = logic,
    parameter type w_chan_t = logic,
    parameter type b_chan_t = logic,
    parameter type ar_chan_t = logic,
    parameter type r_chan_t = logic,
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic
) (
    // Endpoint clock domain
    input  logic     ep_clk_i,
    input  logic     ep_rst_ni,      // endpoint reset, asynchronous
    // NoC clock domain
    input  logic     noc_clk_i,
    input  logic     noc_rst_ni,     // NoC reset, asynchronous
    // Test
    input  logic     scan_mode_i,    // 1: the reset synchronizers pass the pin resets
    // Quiesce, endpoint side (endpoint clock)
    input  logic     ep_qreq_i,      // qreq pin
    output logic     ep_qack_o,      // qack pin
    // Quiesce, NoC side (NoC clock)
    input  logic     noc_qreq_i,     // QUIESCE_REQ register bit
    output logic     noc_qreq_o,     // to the network interface's quiesce_req_i
    input  logic     noc_qack_i,     // from the network interface's quiesce_ack_o
    // Manager side: the endpoint when EpIsManager = 1, else the SI (NoC clock)
    input  axi_req_t axi_mgr_req_i,
    output axi_rsp_t axi_mgr_rsp_o,
    // Subordinate side: the MI (NoC clock) when EpIsManager = 1, else the endpoint
    output axi_req_t axi_sub_req_o,
    input  axi_rsp_t axi_sub_rsp_i
);

  localparam int unsigned ChanDepth = Cfg.cdc_depth;
  localparam int unsigned ReqHandshakeW = 5;  // aw_valid, w_valid, b_ready, ar_valid, r_ready
  localparam int unsigned RspHandshakeW = 5;  // aw_ready, ar_ready, w_ready, b_valid, r_valid

  `ORI_ASSERT_INIT(CfgLegal, ori_pkg::cfg_is_legal(Cfg))
  `ORI_ASSERT_INIT(AxiReqTypeWidth, $bits(axi_req_t) == $bits(aw_chan_t) + $bits(w_chan_t) + $bits
                   (ar_chan_t) + ReqHandshakeW)
  `ORI_ASSERT_INIT(AxiRspTypeWidth, $bits(axi_rsp_t) == $bits(b_chan_t) + $bits(r_chan_t)
                   + RspHandshakeW)

  // Pin resets synchronized into each domain
  logic ep_rst_in_ep_n;
  logic noc_rst_in_ep_n;
  logic ep_rst_in_noc_n;
  logic noc_rst_in_noc_n;
  // Reset of each side of the FIFOs
  logic ep_side_rst_n;
  logic noc_side_rst_n;
  // Clock and reset of the manager and subordinate sides
  logic mgr_clk;
  logic mgr_rst_n;
  logic sub_clk;
  logic sub_rst_n;

  // ------------------------------------------------------------------------------------------
  // Reset synchronizers. Each side's reset is the AND of two synchronized resets of its own
  // domain, so it asserts as soon as either pin reset asserts and releases on an edge of its
  // own clock. Both sides therefore enter reset together, as ori_cdc_fifo requires, and leave
  // it independently.
  // ------------------------------------------------------------------------------------------
  ori_rst_sync u_ep_rst_in_ep (
      .clk_i      (ep_clk_i),
      .rst_ni     (ep_rst_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (ep_rst_in_ep_n)
  );

  ori_rst_sync u_noc_rst_in_ep (
      .clk_i      (ep_clk_i),
      .rst_ni     (noc_rst_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (noc_rst_in_ep_n)
  );

  ori_rst_sync u_ep_rst_in_noc (
      .clk_i      (noc_clk_i),
      .rst_ni     (ep_rst_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (ep_rst_in_noc_n)
  );

  ori_rst_sync u_noc_rst_in_noc (
      .clk_i      (noc_clk_i),
      .rst_ni     (noc_rst_ni),
      .scan_mode_i(scan_mode_i),
      .rst_no     (noc_rst_in_noc_n)
  );

  assign ep_side_rst_n  = ep_rst_in_ep_n && noc_rst_in_ep_n;
  assign noc_side_rst_n = ep_rst_in_noc_n && noc_rst_in_noc_n;

  // ------------------------------------------------------------------------------------------
  // Side selection: wiring only, fixed at elaboration.
  // ------------------------------------------------------------------------------------------
  if (EpIsManager) begin : g_ep_manager
    assign mgr_clk   = ep_clk_i;
    assign mgr_rst_n = ep_side_rst_n;
    assign sub_clk   = noc_clk_i;
    assign sub_rst_n = noc_side_rst_n;
  end else begin : g_ep_subordinate
    assign mgr_clk   = noc_clk_i;
    assign mgr_rst_n = noc_side_rst_n;
    assign sub_clk   = ep_clk_i;
    assign sub_rst_n = ep_side_rst_n;
  end

  // ------------------------------------------------------------------------------------------
  // Quiesce
  // ------------------------------------------------------------------------------------------
  logic aw_gate;
  logic w_gate;
  logic ar_gate;
  logic aw_fifo_ready;
  logic w_fifo_ready;
  logic ar_fifo_ready;
  logic b_mgr_valid;
  logic r_mgr_valid;

  assign axi_mgr_rsp_o.aw_ready = aw_fifo_ready && aw_gate;
  assign axi_mgr_rsp_o.w_ready  = w_fifo_ready && w_gate;
  assign axi_mgr_rsp_o.ar_ready = ar_fifo_ready && ar_gate;

  if (EpIsManager) begin : g_mgr_quiesce
    // Signed count of AW handshakes minus W bursts (WLAST handshakes): positive while an
    // accepted AW lacks its W burst, negative while W bursts lead their AWs. Behind an MI it
    // stays far inside its range (the FIFOs and the MI's queues bound either lead); it
    // saturates, and a saturated count while fenced is asserted against.
    localparam int unsigned WbalW = 8;
    localparam logic signed [WbalW-1:0] WbalMax = 8'sd127;
    localparam logic signed [WbalW-1:0] WbalMin = -8'sd127;

    logic                    qreq_noc_in_ep;
    logic                    fence_q;  // endpoint side fenced (reset value: fenced)
    logic                    fence_d;
    logic                    fenced_q;  // the crossing bit toward the NoC side
    logic signed [WbalW-1:0] wbal_q;
    logic signed [WbalW-1:0] wbal_d;
    logic                    aw_hs;
    logic                    wlast_hs;
    logic                    fenced_in_noc;
    logic        [      1:0] qreq_dly_q;  // covers the FIFO read-side valid register
    logic                    qack_in_ep;
    logic        [      1:0] qack_dly_q;  // covers the R and B FIFO pointer latency
    logic                    ep_qack_q;
    logic                    ep_qack_d;
    logic                    ep_live_q;  // out of reset, for the assertions

    // Reset value 1: a QUIESCE_REQ bit held across an endpoint reset keeps the fence closed
    // while the synchronizer refills, instead of opening it for its two cycles.
    ori_sync #(
        .ResetValue(1'b1)
    ) u_noc_qreq_sync (
        .clk_i (ep_clk_i),
        .rst_ni(ep_side_rst_n),
        .d_i   (noc_qreq_i),
        .q_o   (qreq_noc_in_ep)
    );

    assign aw_hs = axi_mgr_req_i.aw_valid && axi_mgr_rsp_o.aw_ready;
    assign wlast_hs = axi_mgr_req_i.w_valid && axi_mgr_rsp_o.w_ready &&
        (Lite || axi_mgr_req_i.w.last);

    always_comb begin : wbal_next
      wbal_d = wbal_q;
      if (aw_hs && !wlast_hs && (wbal_q != WbalMax)) wbal_d = wbal_q + 8'sd1;
      if (!aw_hs && wlast_hs && (wbal_q != WbalMin)) wbal_d = wbal_q - 8'sd1;
    end

    assign fence_d = ep_qreq_i || qreq_noc_in_ep;

    // Four-phase acknowledge toward the endpoint: it rises once the NI has acknowledged, the
    // fence holds now and in the next cycle and the B and R FIFOs have emptied toward the
    // manager; it falls only after the request has been dropped and the NI's acknowledge has
    // fallen (seen through the same delay), so that a new request can never meet the stale
    // acknowledge of the previous one.
    always_comb begin : ep_qack_next
      ep_qack_d = ep_qack_q;
      if (!ep_qack_q) begin
        ep_qack_d = qack_dly_q[1] && fence_q && fence_d && !b_mgr_valid && !r_mgr_valid;
      end else if (!fence_q && !qack_dly_q[1]) begin
        ep_qack_d = 1'b0;
      end
    end

    always_ff @(posedge ep_clk_i or negedge ep_side_rst_n) begin : ep_fence_regs
      if (!ep_side_rst_n) begin
        fence_q    <= 1'b1;
        fenced_q   <= 1'b1;
        wbal_q     <= '0;
        qack_dly_q <= '0;
        ep_qack_q  <= 1'b0;
        ep_live_q  <= 1'b0;
      end else begin
        fence_q    <= fence_d;
        fenced_q   <= fence_q;
        wbal_q     <= wbal_d;
        qack_dly_q <= {qack_dly_q[0], qack_in_ep};
        ep_qack_q  <= ep_qack_d;
        ep_live_q  <= 1'b1;
      end
    end

    // Gates from registers only: an AW whose W burst is already in, a W for an accepted AW.
    assign aw_gate   = !fence_q || (wbal_q < 0);
    assign w_gate    = !fence_q || (wbal_q > 0);
    assign ar_gate   = !fence_q;
    assign ep_qack_o = ep_qack_q;

    ori_sync #(
        .ResetValue(1'b1)
    ) u_fenced_sync (
        .clk_i (noc_clk_i),
        .rst_ni(noc_side_rst_n),
        .d_i   (fenced_q),
        .q_o   (fenced_in_noc)
    );

    always_ff @(posedge noc_clk_i or negedge noc_side_rst_n) begin : noc_qreq_regs
      if (!noc_side_rst_n) begin
        qreq_dly_q <= '1;
      end else begin
        qreq_dly_q <= {qreq_dly_q[0] && fenced_in_noc, fenced_in_noc};
      end
    end

    assign noc_qreq_o = qreq_dly_q[1];

    ori_sync u_qack_sync (
        .clk_i (ep_clk_i),
        .rst_ni(ep_side_rst_n),
        .d_i   (noc_qack_i),
        .q_o   (qack_in_ep)
    );

    `ORI_ASSERT(FenceHoldsAr, (fence_q && axi_mgr_req_i.ar_valid) |-> !axi_mgr_rsp_o.ar_ready,
                ep_clk_i, ep_live_q)
    `ORI_ASSERT(FenceHoldsAw, (fence_q && aw_hs) |-> (wbal_q < 0), ep_clk_i, ep_live_q)
    `ORI_ASSERT(FenceHoldsW,
                (fence_q && axi_mgr_req_i.w_valid && axi_mgr_rsp_o.w_ready) |-> (wbal_q > 0),
                ep_clk_i, ep_live_q)
    `ORI_ASSERT(WbalNotSaturatedWhenFenced,
                fence_q |-> ((wbal_q != WbalMax) && (wbal_q != WbalMin)), ep_clk_i, ep_live_q)
    `ORI_ASSERT(QackRisesFenced, (ep_qack_d && !ep_qack_q) |-> fence_d, ep_clk_i, ep_live_q)
  end else begin : g_sub_quiesce
    logic ep_qreq_in_noc;

    // Reset value 1: the crossing's NoC side is reset with the endpoint, and a pin request held
    // across that reset must not let the SI issue to the subordinate while it is in reset.
    ori_sync #(
        .ResetValue(1'b1)
    ) u_qreq_sync (
        .clk_i (noc_clk_i),
        .rst_ni(noc_side_rst_n),
        .d_i   (ep_qreq_i),
        .q_o   (ep_qreq_in_noc)
    );

    ori_sync u_qack_sync (
        .clk_i (ep_clk_i),
        .rst_ni(ep_side_rst_n),
        .d_i   (noc_qack_i),
        .q_o   (ep_qack_o)
    );

    assign noc_qreq_o = noc_qreq_i || ep_qreq_in_noc;
    assign aw_gate    = 1'b1;
    assign w_gate     = 1'b1;
    assign ar_gate    = 1'b1;

    logic unused_lite;
    assign unused_lite = Lite;
  end

  // ------------------------------------------------------------------------------------------
  // AXI5 fields: passed with Axi5, zero without
  // ------------------------------------------------------------------------------------------
  aw_chan_t aw_in;
  w_chan_t  w_in;
  ar_chan_t ar_in;
  r_chan_t  r_in;

  always_comb begin : axi5_fields
    aw_in = axi_mgr_req_i.aw;
    w_in  = axi_mgr_req_i.w;
    ar_in = axi_mgr_req_i.ar;
    r_in  = axi_sub_rsp_i.r;
    if (!Axi5) begin
      aw_in.addrchk = '0;
      w_in.poison   = '0;
      w_in.datachk  = '0;
      ar_in.addrchk = '0;
      r_in.poison   = '0;
      r_in.datachk  = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Manager to subordinate: AW, W, AR
  // ------------------------------------------------------------------------------------------
  ori_cdc_fifo #(
      .Depth (ChanDepth),
      .data_t(aw_chan_t)
  ) u_aw_fifo (
      .wr_clk_i  (mgr_clk),
      .wr_rst_ni (mgr_rst_n),
      .wr_valid_i(axi_mgr_req_i.aw_valid && aw_gate),
      .wr_ready_o(aw_fifo_ready),
      .wr_data_i (aw_in),
      .rd_clk_i  (sub_clk),
      .rd_rst_ni (sub_rst_n),
      .rd_valid_o(axi_sub_req_o.aw_valid),
      .rd_ready_i(axi_sub_rsp_i.aw_ready),
      .rd_data_o (axi_sub_req_o.aw)
  );

  ori_cdc_fifo #(
      .Depth (ChanDepth),
      .data_t(w_chan_t)
  ) u_w_fifo (
      .wr_clk_i  (mgr_clk),
      .wr_rst_ni (mgr_rst_n),
      .wr_valid_i(axi_mgr_req_i.w_valid && w_gate),
      .wr_ready_o(w_fifo_ready),
      .wr_data_i (w_in),
      .rd_clk_i  (sub_clk),
      .rd_rst_ni (sub_rst_n),
      .rd_valid_o(axi_sub_req_o.w_valid),
      .rd_ready_i(axi_sub_rsp_i.w_ready),
      .rd_data_o (axi_sub_req_o.w)
  );

  ori_cdc_fifo #(
      .Depth (ChanDepth),
      .data_t(ar_chan_t)
  ) u_ar_fifo (
      .wr_clk_i  (mgr_clk),
      .wr_rst_ni (mgr_rst_n),
      .wr_valid_i(axi_mgr_req_i.ar_valid && ar_gate),
      .wr_ready_o(ar_fifo_ready),
      .wr_data_i (ar_in),
      .rd_clk_i  (sub_clk),
      .rd_rst_ni (sub_rst_n),
      .rd_valid_o(axi_sub_req_o.ar_valid),
      .rd_ready_i(axi_sub_rsp_i.ar_ready),
      .rd_data_o (axi_sub_req_o.ar)
  );

  // ------------------------------------------------------------------------------------------
  // Subordinate to manager: B, R. At an MI the manager side is the endpoint side.
  // ------------------------------------------------------------------------------------------
  assign axi_mgr_rsp_o.b_valid = b_mgr_valid;
  assign axi_mgr_rsp_o.r_valid = r_mgr_valid;

  ori_cdc_fifo #(
      .Depth (ChanDepth),
      .data_t(b_chan_t)
  ) u_b_fifo (
      .wr_clk_i  (sub_clk),
      .wr_rst_ni (sub_rst_n),
      .wr_valid_i(axi_sub_rsp_i.b_valid),
      .wr_ready_o(axi_sub_req_o.b_ready),
      .wr_data_i (axi_sub_rsp_i.b),
      .rd_clk_i  (mgr_clk),
      .rd_rst_ni (mgr_rst_n),
      .rd_valid_o(b_mgr_valid),
      .rd_ready_i(axi_mgr_req_i.b_ready),
      .rd_data_o (axi_mgr_rsp_o.b)
  );

  ori_cdc_fifo #(
      .Depth (ChanDepth),
      .data_t(r_chan_t)
  ) u_r_fifo (
      .wr_clk_i  (sub_clk),
      .wr_rst_ni (sub_rst_n),
      .wr_valid_i(axi_sub_rsp_i.r_valid),
      .wr_ready_o(axi_sub_req_o.r_ready),
      .wr_data_i (r_in),
      .rd_clk_i  (mgr_clk),
      .rd_rst_ni (mgr_rst_n),
      .rd_valid_o(r_mgr_valid),
      .rd_ready_i(axi_mgr_req_i.r_ready),
      .rd_data_o (axi_mgr_rsp_o.r)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions: each side is in reset whenever either pin reset is asserted (sampled on its
  // own clock, not disabled by reset).
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(EpSideResetWithPins, !(ep_rst_ni && noc_rst_ni) |-> !ep_side_rst_n, ep_clk_i, 1'b1)
  `ORI_ASSERT(NocSideResetWithPins, !(ep_rst_ni && noc_rst_ni) |-> !noc_side_rst_n, noc_clk_i, 1'b1)

endmodule
