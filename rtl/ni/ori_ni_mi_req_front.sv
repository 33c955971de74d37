// ori_ni_mi_req_front: request front end of the manager interface, for the write (index 0)
// and read (index 1) address channels. Each direction has a two-entry queue (ax_ready_o is its
// registered not-full flag), then a decode stage: the address regions (ori_ni_mi_decode) and
// the burst legality check (ori_ni_mi_check) of the queue front are registered together with
// the request, so neither compare is in the AXI handshake path nor in the tag lookup. A miss
// is marked local with DECERR, an illegal burst local with SLVERR (also where it misses).
// The decode stage holds its request until issue_i; it reloads in the same cycle, so one
// request per cycle and direction can pass. Latency: a request accepted in cycle t is in the
// decode stage in cycle t+2.
`include "ori_assert.svh"

module ori_ni_mi_req_front #(
    parameter  ori_pkg::cfg_t Cfg    = ori_cfg_pkg::EdgeCfg,
    parameter  type           ax_t   = logic,
    parameter  type           dec_t  = logic,
    localparam int unsigned   NumDir = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Address channels, by direction
    input  logic               [NumDir-1:0] ax_valid_i,
    output logic               [NumDir-1:0] ax_ready_o,
    input  ax_t                [NumDir-1:0] ax_i,
    // Decode stage toward the issue stage
    output logic               [NumDir-1:0] dec_valid_o,
    output dec_t               [NumDir-1:0] dec_o,
    input  logic               [NumDir-1:0] issue_i,
    // Node registers (address regions)
    input  ori_pkg::node_req_t              node_req_i,
    output ori_pkg::node_rsp_t              node_rsp_o
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned QueueDepth = 2;

  logic [NumDir-1:0] q_valid;
  logic [NumDir-1:0] q_pop;
  ax_t  [NumDir-1:0] q_ax;

  for (genvar d = 0; d < NumDir; d++) begin : g_ax_queue
    logic [$clog2(QueueDepth+1)-1:0] level;

    ori_fifo #(
        .Depth (QueueDepth),
        .data_t(ax_t)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(ax_valid_i[d]),
        .wr_ready_o(ax_ready_o[d]),
        .wr_data_i (ax_i[d]),
        .rd_valid_o(q_valid[d]),
        .rd_ready_i(q_pop[d]),
        .rd_data_o (q_ax[d]),
        .level_o   (level)
    );

    logic unused_level;
    assign unused_level = ^level;
  end

  // ------------------------------------------------------------------------------------------
  // Decode stage: address regions and burst legality of the queue fronts, registered.
  // ------------------------------------------------------------------------------------------
  logic [NumDir-1:0][AddrW-1:0] dec_addr;
  logic [NumDir-1:0]            dec_hit;
  logic [NumDir-1:0][NodeW-1:0] dec_dest;
  logic [NumDir-1:0]            dec_illegal;
  dec_t [NumDir-1:0]            dec_d;
  dec_t [NumDir-1:0]            dec_q;
  logic [NumDir-1:0]            dec_valid_q;
  logic [NumDir-1:0]            dec_valid_d;

  always_comb begin : decode_addr
    for (int unsigned d = 0; d < NumDir; d++) dec_addr[d] = q_ax[d].addr;
  end

  ori_ni_mi_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .addr_i    (dec_addr),
      .hit_o     (dec_hit),
      .dest_o    (dec_dest),
      .node_req_i(node_req_i),
      .node_rsp_o(node_rsp_o)
  );

  for (genvar d = 0; d < NumDir; d++) begin : g_check
    ori_ni_mi_check #(
        .Cfg(Cfg)
    ) u_check (
        .len_i    (q_ax[d].len),
        .size_i   (q_ax[d].size),
        .burst_i  (q_ax[d].burst),
        .addr_i   (q_ax[d].addr[11:0]),
        .illegal_o(dec_illegal[d])
    );
  end

  // An illegal burst is answered SLVERR even where its address also misses.
  always_comb begin : decode_result
    for (int unsigned d = 0; d < NumDir; d++) begin
      dec_d[d].ax        = q_ax[d];
      dec_d[d].dest      = dec_dest[d];
      dec_d[d].local_rsp = dec_illegal[d] || !dec_hit[d];
      dec_d[d].resp      = dec_illegal[d] ? ori_pkg::AxiRespSlverr : ori_pkg::AxiRespDecerr;
    end
  end

  always_comb begin : decode_load
    for (int unsigned d = 0; d < NumDir; d++) begin
      q_pop[d]       = q_valid[d] && (!dec_valid_q[d] || issue_i[d]);
      dec_valid_d[d] = q_pop[d] || (dec_valid_q[d] && !issue_i[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : decode_valid_reg
    if (!rst_ni) begin
      dec_valid_q <= '0;
    end else begin
      dec_valid_q <= dec_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : decode_data_reg
    for (int unsigned d = 0; d < NumDir; d++) begin
      if (q_pop[d]) dec_q[d] <= dec_d[d];
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o       = dec_q;

  `ORI_ASSUME(AxValidHeld0, (ax_valid_i[0] && !ax_ready_o[0]) |=> ax_valid_i[0], clk_i, rst_ni)
  `ORI_ASSUME(AxValidHeld1, (ax_valid_i[1] && !ax_ready_o[1]) |=> ax_valid_i[1], clk_i, rst_ni)
  `ORI_ASSERT(IssueOnlyValid, (issue_i & ~dec_valid_q) == '0, clk_i, rst_ni)

endmodule
