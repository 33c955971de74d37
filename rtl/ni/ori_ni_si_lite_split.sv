// ori_ni_si_lite_split: burst splitter of one direction (AW or AR) of the AXI4-Lite conversion
// at the subordinate interface. A burst of the core (ax_valid_i / ax_ready_o) is split into
// len + 1 single transfers with the INCR, WRAP or FIXED address sequence (next address within
// the 4 KiB page: an INCR burst never crosses it, a WRAP region is at most 2 KiB), offered on
// lite_valid_o / lite_ready_i. At most Cfg.si_outstanding transfers are outstanding at the Lite
// port: a transfer counts from its address handshake until rsp_done_i (its B, or its R beat).
// An order FIFO of {ID, len} per burst, written as the burst is taken, names the burst that
// the next responses belong to (AXI4-Lite answers in order); ord_pop_i removes its front. Its
// front entry is a register (the other entries in an ori_fifo behind it), so that the ID and
// len of the next response, which the read and write trackers compare against their entries
// on the response handshake path, come from a flop and not through a read multiplexer.
// clr_i (the fence) returns it to its reset state: no burst, no transfer counted, order FIFO
// empty, lite_valid_o low.
// Latency: a burst taken in t offers its first transfer in t+1, then one per cycle; the next
// burst is taken in the cycle of the previous one's last transfer handshake.
`include "ori_assert.svh"

module ori_ni_si_lite_split #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  type           ax_chan_t = logic,                 // AW or AR of the AXI bundle
    localparam int unsigned   AddrW     = Cfg.axi_addr_w,
    localparam int unsigned   IdW       = Cfg.axi_id_w,
    localparam int unsigned   BeatsW    = ori_pkg::BeatsW,
    localparam int unsigned   ProtW     = ori_pkg::AxiProtW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clr_i,         // synchronous return to the reset state
    // Bursts from the SI core
    input  logic                  ax_valid_i,
    output logic                  ax_ready_o,
    input  ax_chan_t              ax_i,
    // Single transfers toward the AXI4-Lite port
    output logic                  lite_valid_o,
    input  logic                  lite_ready_i,
    output logic     [ AddrW-1:0] lite_addr_o,
    output logic     [ ProtW-1:0] lite_prot_o,
    // One transfer answered at the Lite port
    input  logic                  rsp_done_i,
    // Order FIFO front: the burst of the next response
    output logic                  ord_valid_o,
    output logic     [   IdW-1:0] ord_id_o,
    output logic     [BeatsW-1:0] ord_len_o,
    input  logic                  ord_pop_i,
    // No burst, transfer or order entry held (for idle_o)
    output logic                  idle_o
);

  localparam int unsigned PageW = 12;  // 4 KiB
  localparam int unsigned SizeW = ori_pkg::AxiSizeW;
  localparam int unsigned BurstW = ori_pkg::AxiBurstW;
  localparam int unsigned OrderDepth = Cfg.si_outstanding;
  localparam int unsigned MaxOut = Cfg.si_outstanding;
  localparam int unsigned OutW = $clog2(MaxOut + 1);
  localparam logic [OutW-1:0] MaxOutCnt = OutW'(MaxOut);

  `ORI_ASSERT_INIT(AddrHoldsPage, AddrW > PageW)
  `ORI_ASSERT_INIT(OrderDepthInRange, OrderDepth >= 2)

  typedef struct packed {
    logic [IdW-1:0]    id;
    logic [BeatsW-1:0] len;
  } order_t;

  // Burst in progress: current address and the fields of its address sequence.
  typedef struct packed {
    logic [AddrW-1:0]  addr;
    logic [BeatsW-1:0] len;
    logic [SizeW-1:0]  size;
    logic [BurstW-1:0] burst;
    logic [ProtW-1:0]  prot;
  } split_t;

  // Address of the next transfer of a burst (AXI4 address sequence), within the 4 KiB page.
  function automatic logic [AddrW-1:0] next_addr(
      input logic [AddrW-1:0] addr, input logic [BeatsW-1:0] len, input logic [SizeW-1:0] size,
      input logic [BurstW-1:0] burst);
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

  logic                busy_d;
  logic                busy_q;
  split_t              cur_d;
  split_t              cur_q;
  logic   [BeatsW-1:0] cnt_d;
  logic   [BeatsW-1:0] cnt_q;
  logic   [  OutW-1:0] out_d;
  logic   [  OutW-1:0] out_q;
  logic                take;
  logic                sub_fire;
  logic                done;
  logic                ord_wr_ready;
  order_t              ord_push;

  // A transfer is offered only below the outstanding limit; the count rises only with a
  // handshake, so a valid once raised stays until its handshake.
  assign lite_valid_o = busy_q && (out_q != MaxOutCnt) && !clr_i;
  assign lite_addr_o  = cur_q.addr;
  assign lite_prot_o  = cur_q.prot;
  assign sub_fire     = lite_valid_o && lite_ready_i;
  assign done         = sub_fire && (cnt_q == cur_q.len);
  assign ax_ready_o   = (!busy_q || done) && ord_wr_ready && !clr_i;
  assign take         = ax_valid_i && ax_ready_o;

  // ------------------------------------------------------------------------------------------
  // Split state
  // ------------------------------------------------------------------------------------------
  always_comb begin : split_next
    busy_d = busy_q;
    cur_d  = cur_q;
    cnt_d  = cnt_q;
    if (clr_i) begin
      busy_d = 1'b0;
    end else if (take) begin
      busy_d = 1'b1;
      cnt_d = '0;
      cur_d = '{
          addr: ax_i.addr,
          len: ax_i.len[BeatsW-1:0],
          size: ax_i.size,
          burst: ax_i.burst,
          prot: ax_i.prot
      };
    end else if (done) begin
      busy_d = 1'b0;
    end else if (sub_fire) begin
      cnt_d      = cnt_q + 1'b1;
      cur_d.addr = next_addr(cur_q.addr, cur_q.len, cur_q.size, cur_q.burst);
    end
  end

  always_comb begin : out_next
    out_d = out_q;
    if (sub_fire && !rsp_done_i) out_d = out_q + 1'b1;
    if (rsp_done_i && !sub_fire) out_d = out_q - 1'b1;
    if (clr_i) out_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cnt_q  <= '0;
      out_q  <= '0;
    end else begin
      busy_q <= busy_d;
      cnt_q  <= cnt_d;
      out_q  <= out_d;
    end
  end

  // Current transfer (datapath, written on a take or a transfer).
  always_ff @(posedge clk_i) begin : cur_reg
    if (take || sub_fire) cur_q <= cur_d;
  end

  // ------------------------------------------------------------------------------------------
  // Order FIFO: front register and the queue behind it. Depth, full and empty are those of one
  // FIFO of OrderDepth entries: the queue holds entries only behind a valid front, and the
  // FIFO is full when the queue is (wr_ready_o of the queue, a register output, so a full FIFO
  // takes its next write in the cycle after a read). An entry written into an empty FIFO is
  // readable in the next cycle.
  // ------------------------------------------------------------------------------------------
  logic                            front_valid_d;
  logic                            front_valid_q;
  order_t                          front_d;
  order_t                          front_q;
  logic                            front_load;
  logic                            queue_push;
  logic                            queue_pop;
  logic                            queue_valid;
  order_t                          queue_front;
  logic   [$clog2(OrderDepth)-1:0] unused_queue_level;

  assign ord_push   = '{id: ax_i.id, len: ax_i.len[BeatsW-1:0]};

  // The front leaves (ord_pop_i) and is refilled from the queue, or else takes the new entry
  // when it is empty or leaves with the queue empty; the new entry goes to the queue otherwise.
  assign queue_pop  = ord_pop_i && queue_valid;
  assign queue_push = take && front_valid_q && !(ord_pop_i && !queue_valid);
  assign front_load = queue_pop || (take && !queue_push);

  always_comb begin : front_next
    front_valid_d = front_valid_q;
    front_d       = queue_pop ? queue_front : ord_push;
    if (clr_i) begin
      front_valid_d = 1'b0;
    end else if (front_load) begin
      front_valid_d = 1'b1;
    end else if (ord_pop_i) begin
      front_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : front_ctrl_reg
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
    end else begin
      front_valid_q <= front_valid_d;
    end
  end

  // Front entry (datapath, written when it is loaded).
  always_ff @(posedge clk_i) begin : front_reg
    if (front_load) front_q <= front_d;
  end

  ori_fifo #(
      .Depth (OrderDepth - 1),
      .data_t(order_t)
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .wr_valid_i(queue_push),
      .wr_ready_o(ord_wr_ready),
      .wr_data_i (ord_push),
      .rd_valid_o(queue_valid),
      .rd_ready_i(queue_pop),
      .rd_data_o (queue_front),
      .level_o   (unused_queue_level)
  );

  assign ord_valid_o = front_valid_q;
  assign ord_id_o    = front_q.id;
  assign ord_len_o   = front_q.len;
  assign idle_o      = !busy_q && (out_q == '0) && !front_valid_q;

  localparam int unsigned LenW = ori_pkg::AxiLenW;

  logic unused_fields;
  assign unused_fields = ^{ax_i.len[LenW-1:BeatsW], ax_i.lock, ax_i.cache, ax_i.qos, ax_i.region,
                           ax_i.user, ax_i.addrchk};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(LenInRange, ax_valid_i |-> (ax_i.len[ori_pkg::AxiLenW-1:BeatsW] == '0), clk_i, rst_ni)
  // AXI answers a transfer only after its address handshake, never in the same cycle.
  `ORI_ASSERT(RspHasTransfer, (rsp_done_i && !clr_i) |-> (out_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(OutInRange, out_q <= MaxOutCnt, clk_i, rst_ni)
  `ORI_ASSERT(OrdPopHasEntry, ord_pop_i |-> ord_valid_o, clk_i, rst_ni)
  `ORI_ASSERT(QueueBehindFront, queue_valid |-> front_valid_q, clk_i, rst_ni)
  `ORI_ASSERT(QueuePushHasRoom, queue_push |-> ord_wr_ready, clk_i, rst_ni)
  `ORI_ASSERT(LiteValidStable, (lite_valid_o && !lite_ready_i) |=> (lite_valid_o || clr_i), clk_i,
              rst_ni)
  `ORI_ASSERT(LiteAddrStable, (lite_valid_o && !lite_ready_i) |=> (clr_i || ($stable(lite_addr_o)
                              && $stable(lite_prot_o))), clk_i, rst_ni)

endmodule
