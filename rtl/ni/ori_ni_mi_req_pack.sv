// ori_ni_mi_req_pack: request packer of the manager interface. Takes issued AW and AR
// requests, builds the request layout of the AXI network interface specification ("Packet
// layouts", request on VC2: type, tag, slot, epoch, len, size, burst, lock, cache, prot, qos,
// user, addr, least significant first; AW and AR alike) and sends it as ReqFlits flits (head
// on the first, tail on the last) to the VC2 injection channel of the flit port, one flit per
// cycle. Bits past the layout's end are zero.
// Handshakes: valid_i/ready_o into a two-entry queue (ready_o is its registered not-full
// flag); inj_valid_o/inj_ready_i toward the flit port. Requests leave in issue order.
// Latency: a request accepted in cycle t offers its first flit in cycle t+1.
`include "ori_assert.svh"

module ori_ni_mi_req_pack #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ni_flit_t = logic,
    localparam int unsigned   TagW      = ori_pkg::TagW,
    localparam int unsigned   AddrW     = Cfg.axi_addr_w,
    localparam int unsigned   UserW     = Cfg.axi_user_w,
    localparam int unsigned   NodeW     = ori_pkg::node_w(Cfg),
    localparam int unsigned   LenW      = ori_pkg::AxiLenW,
    localparam int unsigned   SizeW     = ori_pkg::AxiSizeW,
    localparam int unsigned   BurstW    = ori_pkg::AxiBurstW,
    localparam int unsigned   CacheW    = ori_pkg::AxiCacheW,
    localparam int unsigned   ProtW     = ori_pkg::AxiProtW,
    localparam int unsigned   QosW      = ori_pkg::AxiQosW,
    localparam int unsigned   SlotW     = ori_pkg::SlotW,
    localparam int unsigned   EpochW    = ori_pkg::EpochW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Issued request
    input  logic                  valid_i,
    output logic                  ready_o,
    input  logic                  read_i,       // 0 AW, 1 AR
    input  logic     [  TagW-1:0] tag_i,
    input  logic     [ SlotW-1:0] slot_i,
    input  logic     [EpochW-1:0] epoch_i,
    input  logic     [ NodeW-1:0] dest_i,
    input  logic     [  LenW-1:0] len_i,
    input  logic     [ SizeW-1:0] size_i,
    input  logic     [BurstW-1:0] burst_i,
    input  logic                  lock_i,
    input  logic     [CacheW-1:0] cache_i,
    input  logic     [ ProtW-1:0] prot_i,
    input  logic     [  QosW-1:0] qos_i,
    input  logic     [ UserW-1:0] user_i,
    input  logic     [ AddrW-1:0] addr_i,
    // VC2 injection channel of the flit port
    output logic                  inj_valid_o,
    input  logic                  inj_ready_i,
    output ni_flit_t              inj_flit_o,
    // Status
    output logic                  idle_o        // nothing queued
);

  localparam int unsigned FlitW = Cfg.flit_data_w;
  localparam int unsigned ReqW = 1 + TagW + SlotW + EpochW + LenW + SizeW + BurstW + 1 + CacheW +
      ProtW + QosW + UserW + AddrW;
  localparam int unsigned ReqFlits = (ReqW + FlitW - 1) / FlitW;
  localparam int unsigned PadW = ReqFlits * FlitW;
  localparam int unsigned FlitIdxW = ori_pkg::clog2_min1(ReqFlits);
  localparam int unsigned QueueDepth = 2;

  `ORI_ASSERT_INIT(NiFlitTypeWidth, $bits(ni_flit_t) == 3 + NodeW + FlitW)

  typedef struct packed {
    logic [NodeW-1:0] dest;
    logic [ReqW-1:0]  bits;
  } req_pkt_t;

  req_pkt_t                            wr_pkt;
  req_pkt_t                            rd_pkt;
  logic                                rd_valid;
  logic                                rd_pop;
  logic     [$clog2(QueueDepth+1)-1:0] queue_level;
  logic     [            FlitIdxW-1:0] flit_idx_q;
  logic     [            FlitIdxW-1:0] flit_idx_d;
  logic     [            FlitIdxW-1:0] last_idx;
  logic                                last_flit;
  logic     [                PadW-1:0] pad_bits;

  // Layout, least significant field first.
  assign wr_pkt.dest = dest_i;
  assign wr_pkt.bits = {
    addr_i,
    user_i,
    qos_i,
    prot_i,
    cache_i,
    lock_i,
    burst_i,
    size_i,
    len_i,
    epoch_i,
    slot_i,
    tag_i,
    read_i
  };

  ori_fifo #(
      .Depth (QueueDepth),
      .data_t(req_pkt_t)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (1'b0),
      .wr_valid_i(valid_i),
      .wr_ready_o(ready_o),
      .wr_data_i (wr_pkt),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_pop),
      .rd_data_o (rd_pkt),
      .level_o   (queue_level)
  );

  logic unused_queue_level;
  assign unused_queue_level = ^queue_level;

  // ------------------------------------------------------------------------------------------
  // Serializer: flit k carries bits [k * FlitW +: FlitW] of the zero-padded layout.
  // ------------------------------------------------------------------------------------------
  assign pad_bits           = PadW'(rd_pkt.bits);
  assign last_idx           = FlitIdxW'(ReqFlits - 1);
  assign last_flit          = (flit_idx_q == last_idx);
  assign rd_pop             = rd_valid && inj_ready_i && last_flit;

  always_comb begin : flit_build
    inj_flit_o         = '0;
    inj_flit_o.head    = (flit_idx_q == '0);
    inj_flit_o.tail    = last_flit;
    inj_flit_o.poison  = 1'b0;
    inj_flit_o.node    = rd_pkt.dest;
    inj_flit_o.payload = pad_bits[flit_idx_q*FlitW+:FlitW];
  end

  assign inj_valid_o = rd_valid;
  assign idle_o      = !rd_valid;

  always_comb begin : flit_idx_next
    flit_idx_d = flit_idx_q;
    if (rd_valid && inj_ready_i) flit_idx_d = last_flit ? '0 : flit_idx_q + FlitIdxW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : flit_idx_reg
    if (!rst_ni) begin
      flit_idx_q <= '0;
    end else begin
      flit_idx_q <= flit_idx_d;
    end
  end

  if (ReqFlits < (1 << FlitIdxW)) begin : g_idx_check
    `ORI_ASSERT(FlitIdxInRange, flit_idx_q <= FlitIdxW'(ReqFlits - 1), clk_i, rst_ni)
  end
  `ORI_ASSERT(InjStable, (inj_valid_o && !inj_ready_i) |=> (inj_valid_o && $stable(inj_flit_o)),
              clk_i, rst_ni)

endmodule
