// ori_ni_si_btrack: write tracking and B path of the subordinate interface.
// A table of Cfg.si_outstanding entries {valid, ID, err, older}; an entry is allocated for each
// AW that the pending-write store delivers (alloc_i, lowest free entry), in match order. The
// W beats leave in the same order, so an order queue of entry indices names the entry of each
// burst; its last beat (w_last_i) records the burst's error flag there. B responses of one ID
// come back in order (AXI4), and an entry's older mask holds the entries of its ID that were
// allocated before it, so the B of ID x belongs to the valid entry of ID x with no valid older
// entry: one comparison per entry, no search.
// A B of an entry with err set is answered SLVERR, otherwise with the subordinate's response;
// source and tag are the ID's upper and lower bits. The B queue (two entries) decouples the
// response packer; b_ready_o is its not-full flag. wr_done_o pulses when an entry retires.
// Latency: B handshake in t -> b_valid_o in t+1.
`include "ori_assert.svh"

module ori_ni_si_btrack #(
    parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter type           axi_rsp_t = logic,
    parameter type           src_req_t = logic,
    parameter type           b_rsp_t   = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // Allocation: an AW delivered by the pending-write store
    input  logic     alloc_i,
    input  src_req_t alloc_aw_i,
    // Last W beat of a burst accepted by the subordinate, in allocation order
    input  logic     w_last_i,
    input  logic     w_err_i,
    // AXI B channel
    input  axi_rsp_t axi_rsp_i,
    output logic     b_ready_o,
    // B to the response packer
    output logic     b_valid_o,
    input  logic     b_ready_i,
    output b_rsp_t   b_o,
    // A write retired
    output logic     wr_done_o
);

  localparam int unsigned TagW = ori_pkg::TagW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned KeyW = NodeW + TagW;  // the ID bits the SI drives
  localparam int unsigned NumEnt = Cfg.si_outstanding;
  localparam int unsigned EntW = ori_pkg::clog2_min1(NumEnt);

  `ORI_ASSERT_INIT(IdFitsSourceTag, KeyW <= IdW)

  logic   [NumEnt-1:0]             valid_d;
  logic   [NumEnt-1:0]             valid_q;
  logic   [NumEnt-1:0][  KeyW-1:0] key_q;
  logic   [NumEnt-1:0]             err_d;
  logic   [NumEnt-1:0]             err_q;
  logic   [NumEnt-1:0][NumEnt-1:0] older_d;
  logic   [NumEnt-1:0][NumEnt-1:0] older_q;
  logic   [  KeyW-1:0]             alloc_key;
  logic   [NumEnt-1:0]             free_onehot;
  logic   [  EntW-1:0]             free_idx;
  logic   [NumEnt-1:0]             same_key;
  logic   [  KeyW-1:0]             b_key;
  logic   [NumEnt-1:0]             hit;
  logic                            hit_any;
  logic                            hit_err;
  logic                            b_fire;
  logic                            ord_valid;
  logic   [  EntW-1:0]             ord_idx;
  logic                            ord_wr_ready;
  b_rsp_t                          bq_data;

  assign alloc_key = {alloc_aw_i.src, alloc_aw_i.req.tag};
  assign b_key     = axi_rsp_i.b.id[KeyW-1:0];

  // ------------------------------------------------------------------------------------------
  // Allocation: lowest free entry (prefix chain over a parameter-sized vector)
  // ------------------------------------------------------------------------------------------
  always_comb begin : free_find
    logic below;
    below    = 1'b0;
    free_idx = '0;
    for (int unsigned e = 0; e < NumEnt; e++) begin
      free_onehot[e] = !valid_q[e] && !below;
      below          = below || !valid_q[e];
      if (free_onehot[e]) free_idx = free_idx | EntW'(e);
    end
  end

  always_comb begin : same_key_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      same_key[e] = valid_q[e] && (key_q[e] == alloc_key);
    end
  end

  // ------------------------------------------------------------------------------------------
  // B lookup: the oldest valid entry of the B's ID
  // ------------------------------------------------------------------------------------------
  always_comb begin : hit_find
    for (int unsigned e = 0; e < NumEnt; e++) begin
      hit[e] = valid_q[e] && (key_q[e] == b_key) && ((older_q[e] & valid_q) == '0);
    end
  end

  assign hit_any = |hit;
  assign hit_err = |(hit & err_q);
  assign b_fire  = axi_rsp_i.b_valid && b_ready_o;

  always_comb begin : bq_build
    bq_data      = '0;
    bq_data.src  = b_key[KeyW-1:TagW];
    bq_data.tag  = b_key[TagW-1:0];
    bq_data.resp = hit_err ? ori_pkg::AxiRespSlverr : axi_rsp_i.b.resp;
    bq_data.user = axi_rsp_i.b.user;
  end

  // ------------------------------------------------------------------------------------------
  // Table update. A freed entry's bit is cleared in every older mask when it is allocated
  // again, so a mask never names a later occupant.
  // ------------------------------------------------------------------------------------------
  always_comb begin : table_next
    valid_d = valid_q;
    err_d   = err_q;
    older_d = older_q;
    if (b_fire) valid_d = valid_q & ~hit;
    if (w_last_i && ord_valid) err_d[ord_idx] = err_q[ord_idx] || w_err_i;
    if (alloc_i) begin
      for (int unsigned e = 0; e < NumEnt; e++) begin
        older_d[e] = older_q[e] & ~free_onehot;
      end
      older_d[free_idx] = same_key;
      valid_d           = valid_d | free_onehot;
      err_d[free_idx]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : table_ctrl_reg
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // err and older are read only for valid entries; both are written on allocation.
  always_ff @(posedge clk_i) begin : table_data_reg
    if (alloc_i || w_last_i) begin
      err_q   <= err_d;
      older_q <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin : key_reg
    for (int unsigned e = 0; e < NumEnt; e++) begin
      if (alloc_i && free_onehot[e]) key_q[e] <= alloc_key;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Order of W bursts: entry index per allocation, popped by the last beat
  // ------------------------------------------------------------------------------------------
  logic [$clog2(NumEnt+1)-1:0] unused_order_level;

  ori_fifo #(
      .Depth (NumEnt),
      .data_t(logic [EntW-1:0])
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(alloc_i),
      .wr_ready_o(ord_wr_ready),
      .wr_data_i (free_idx),
      .rd_valid_o(ord_valid),
      .rd_ready_i(w_last_i),
      .rd_data_o (ord_idx),
      .level_o   (unused_order_level)
  );

  // ------------------------------------------------------------------------------------------
  // B queue
  // ------------------------------------------------------------------------------------------
  logic [$clog2(2+1)-1:0] unused_b_queue_level;

  ori_fifo #(
      .Depth (2),
      .data_t(b_rsp_t)
  ) u_b_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(axi_rsp_i.b_valid),
      .wr_ready_o(b_ready_o),
      .wr_data_i (bq_data),
      .rd_valid_o(b_valid_o),
      .rd_ready_i(b_ready_i),
      .rd_data_o (b_o),
      .level_o   (unused_b_queue_level)
  );

  assign wr_done_o = b_fire && hit_any;

  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.ar_ready, axi_rsp_i.w_ready, axi_rsp_i.r,
                        axi_rsp_i.r_valid, alloc_aw_i.req};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(AllocHasFree, alloc_i |-> (|free_onehot), clk_i, rst_ni)
  `ORI_ASSERT(OrderHasRoom, alloc_i |-> ord_wr_ready, clk_i, rst_ni)
  `ORI_ASSERT(WLastHasEntry, w_last_i |-> ord_valid, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(HitOneHot0, hit, clk_i, rst_ni)
  `ORI_ASSERT(BHasEntry, axi_rsp_i.b_valid |-> hit_any, clk_i, rst_ni)
  // ID bits above {source, tag}, where the ID has any, are driven zero by the SI.
  if (KeyW < IdW) begin : g_id_upper_chk
    `ORI_ASSERT(BIdUpperZero, axi_rsp_i.b_valid |-> (axi_rsp_i.b.id[IdW-1:KeyW] == '0), clk_i,
                rst_ni)
  end

endmodule
