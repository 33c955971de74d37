// ori_ni_mi_req_front: request front end of the manager interface, for the write (index 0)
// and read (index 1) address channels. With Lite = 1 a request is first taken as one beat of
// the full data width, INCR, ID 0. The region compares (ori_ni_mi_decode) and the burst
// legality check (ori_ni_mi_check) run on the request as it enters its two-entry queue and
// are stored with it as a match vector and an illegal flag, with the handshake's time stamp.
// The two directions share one compare port: a request taken alone is compared in its
// handshake cycle; when AW and AR are taken in the same cycle the AR is compared and the AW
// waits one cycle in a hold register, whose compare has the port to itself in the next cycle
// (AxREADY of both channels is low while the hold register is full). AxREADY is the AND of
// the queue's registered not-full flag and the hold register's empty flag. The decode stage
// then selects the lowest matching region's destination and registers {request, dest, local,
// resp, stamp}, so no compare is in the AXI handshake path, the decode stage or the tag
// lookup. A miss is local with DECERR, an illegal burst local with SLVERR (also where it
// misses). The decode stage holds its request until issue_i; it reloads in the same cycle, so
// one request per cycle and direction can pass. With Axi5 the address check (AxADDRCHK, odd
// parity per address byte) runs beside the compares: a request that fails it is local with
// SLVERR whatever its decode and legality, and addr_chk_o pulses with its AXI handshake.
// Latency: a request accepted in cycle t is in the decode stage in cycle t+2, an AW taken in
// the same cycle as an AR in cycle t+3.
`include "ori_assert.svh"

module ori_ni_mi_req_front #(
    parameter  ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
    parameter  bit            Lite      = 1'b0,
    parameter  bit            Axi5      = 1'b0,                  // AXI5 address check
    parameter  type           axi_req_t = logic,
    parameter  type           ax_t      = logic,
    parameter  type           dec_t     = logic,
    parameter  int unsigned   StampW    = ori_pkg::LatW + 4,
    localparam int unsigned   NumDir    = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI port: the AW and AR channels are read; ready by direction (AWREADY, ARREADY)
    input  axi_req_t                        axi_req_i,
    input  logic               [StampW-1:0] stamp_i,      // time stamp of this cycle
    output logic               [NumDir-1:0] ax_ready_o,
    output logic               [NumDir-1:0] addr_chk_o,   // AxADDRCHK failed (handshake)
    // Decode stage toward the issue stage
    output logic               [NumDir-1:0] dec_valid_o,
    output dec_t               [NumDir-1:0] dec_o,
    input  logic               [NumDir-1:0] issue_i,
    // Node registers (address regions)
    input  ori_pkg::node_req_t              node_req_i,
    output ori_pkg::node_rsp_t              node_rsp_o,
    // Status
    output logic                            empty_o       // queues and decode stage empty
);

  localparam int unsigned AddrW = Cfg.axi_addr_w;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);
  localparam int unsigned NumRegions = ori_pkg::NumAddrRegions;
  localparam int unsigned PageW = 12;  // byte offset within a 4 KiB page
  localparam int unsigned MaxSize = $clog2(Cfg.axi_data_w / 8);
  localparam int unsigned QueueDepth = 2;

  // Queue entry: the request with its region matches and its legality.
  typedef struct packed {
    ax_t                   ax;
    logic [NumRegions-1:0] match;
    logic                  illegal;
    logic                  addr_err;  // AxADDRCHK failed (read only with Axi5)
    logic [StampW-1:0]     stamp;
  } entry_t;

  // Hold register: an AW waiting for the compare port.
  typedef struct packed {
    ax_t               ax;
    logic              illegal;
    logic              addr_err;
    logic [StampW-1:0] stamp;
  } hold_t;

  ax_t    [NumDir-1:0] ax_in;
  logic   [NumDir-1:0] in_illegal;
  logic   [NumDir-1:0] in_addr_err;
  entry_t [NumDir-1:0] in_entry;
  logic   [NumDir-1:0] q_wr_valid;
  logic   [NumDir-1:0] q_wr_ready;
  logic   [NumDir-1:0] q_valid;
  logic   [NumDir-1:0] q_pop;
  entry_t [NumDir-1:0] q_entry;

  ax_t    [NumDir-1:0] ax_axi;
  logic   [NumDir-1:0] ax_valid;

  // Address channels as the MI keeps them (AxREGION is not carried); index 0 AW, 1 AR.
  always_comb begin : ax_input
    ax_axi[0] = '{
        id: axi_req_i.aw.id,
        addr: axi_req_i.aw.addr,
        len: axi_req_i.aw.len,
        size: axi_req_i.aw.size,
        burst: axi_req_i.aw.burst,
        lock: axi_req_i.aw.lock,
        cache: axi_req_i.aw.cache,
        prot: axi_req_i.aw.prot,
        qos: axi_req_i.aw.qos,
        user: axi_req_i.aw.user
    };
    ax_axi[1] = '{
        id: axi_req_i.ar.id,
        addr: axi_req_i.ar.addr,
        len: axi_req_i.ar.len,
        size: axi_req_i.ar.size,
        burst: axi_req_i.ar.burst,
        lock: axi_req_i.ar.lock,
        cache: axi_req_i.ar.cache,
        prot: axi_req_i.ar.prot,
        qos: axi_req_i.ar.qos,
        user: axi_req_i.ar.user
    };
    ax_valid[0] = axi_req_i.aw_valid;
    ax_valid[1] = axi_req_i.ar_valid;
  end

  // The W channel and the B and R readies go to the write and response paths; AxREGION is not
  // carried.
  logic unused_axi;
  assign unused_axi = (^axi_req_i.w) ^ axi_req_i.w_valid ^ axi_req_i.b_ready ^
      axi_req_i.r_ready ^ (^axi_req_i.aw.region) ^ (^axi_req_i.ar.region);

  // AXI5 address check on the request as it enters its queue (the address as received, before
  // the AXI4-Lite mapping, which keeps it).
  if (Axi5) begin : g_addr_chk
    logic [NumDir-1:0][$bits(axi_req_i.aw.addrchk)-1:0] addr_fail;

    ori_byte_parity_chk #(
        .Width(AddrW)
    ) u_aw_chk (
        .data_i(axi_req_i.aw.addr),
        .chk_i (axi_req_i.aw.addrchk),
        .fail_o(addr_fail[0]),
        .any_o (in_addr_err[0])
    );

    ori_byte_parity_chk #(
        .Width(AddrW)
    ) u_ar_chk (
        .data_i(axi_req_i.ar.addr),
        .chk_i (axi_req_i.ar.addrchk),
        .fail_o(addr_fail[1]),
        .any_o (in_addr_err[1])
    );

    logic unused_addr_fail;
    assign unused_addr_fail = ^addr_fail;

    assign addr_chk_o       = in_addr_err & ax_valid & ax_ready_o;
  end else begin : g_no_addr_chk
    assign in_addr_err = '0;
    assign addr_chk_o  = '0;

    logic unused_addrchk;
    assign unused_addrchk = (^axi_req_i.aw.addrchk) ^ (^axi_req_i.ar.addrchk);
  end

  // AXI4-Lite requests are one beat of the full data width, INCR, ID 0.
  always_comb begin : lite_map
    for (int unsigned d = 0; d < NumDir; d++) begin
      ax_in[d] = ax_axi[d];
      if (Lite) begin
        ax_in[d].id    = '0;
        ax_in[d].len   = '0;
        ax_in[d].size  = ori_pkg::AxiSizeW'(MaxSize);
        ax_in[d].burst = ori_pkg::AxiBurstIncr;
      end
    end
  end

  for (genvar d = 0; d < NumDir; d++) begin : g_check
    ori_ni_mi_check #(
        .Cfg(Cfg)
    ) u_check (
        .len_i    (ax_in[d].len),
        .size_i   (ax_in[d].size),
        .burst_i  (ax_in[d].burst),
        .addr_i   (ax_in[d].addr[PageW-1:0]),
        .illegal_o(in_illegal[d])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Shared compare port. A handshake in cycle t writes its queue at the edge ending t, except
  // for an AW taken with an AR: the AR has the port, the AW goes to the hold register and
  // writes its queue one cycle later with the port's match of that cycle. Its queue had room
  // in cycle t and takes no other write before then (AxREADY low while the hold register is
  // full), so that write always finds room. The AW keeps its handshake's time stamp.
  // ------------------------------------------------------------------------------------------
  logic  [    NumDir-1:0] ax_take;
  logic                   both_take;
  logic                   hold_valid_q;
  hold_t                  hold_q;
  logic  [     AddrW-1:0] port_addr;
  logic  [NumRegions-1:0] port_match;

  always_comb begin : port_select
    for (int unsigned d = 0; d < NumDir; d++) begin
      ax_ready_o[d] = q_wr_ready[d] && !hold_valid_q;
      ax_take[d]    = ax_valid[d] && ax_ready_o[d];
    end
    both_take = &ax_take;
    if (hold_valid_q) port_addr = hold_q.ax.addr;
    else if (ax_take[1]) port_addr = ax_in[1].addr;
    else port_addr = ax_in[0].addr;
  end

  always_comb begin : entry_build
    for (int unsigned d = 0; d < NumDir; d++) begin
      in_entry[d] = '{
          ax: ax_in[d],
          match: port_match,
          illegal: in_illegal[d],
          addr_err: in_addr_err[d],
          stamp: stamp_i
      };
    end
    // The hold register holds an AW only.
    q_wr_valid[0] = hold_valid_q || (ax_take[0] && !ax_take[1]);
    q_wr_valid[1] = ax_take[1];
    if (hold_valid_q) begin
      in_entry[0] = '{
          ax: hold_q.ax,
          match: port_match,
          illegal: hold_q.illegal,
          addr_err: hold_q.addr_err,
          stamp: hold_q.stamp
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : hold_valid_reg
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= both_take;
    end
  end

  always_ff @(posedge clk_i) begin : hold_data_reg
    if (both_take) begin
      hold_q <= '{
          ax: ax_in[0],
          illegal: in_illegal[0],
          addr_err: in_addr_err[0],
          stamp: stamp_i
      };
    end
  end

  for (genvar d = 0; d < NumDir; d++) begin : g_ax_queue
    logic [$clog2(QueueDepth+1)-1:0] level;

    ori_fifo #(
        .Depth (QueueDepth),
        .data_t(entry_t)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clr_i     (1'b0),
        .wr_valid_i(q_wr_valid[d]),
        .wr_ready_o(q_wr_ready[d]),
        .wr_data_i (in_entry[d]),
        .rd_valid_o(q_valid[d]),
        .rd_ready_i(q_pop[d]),
        .rd_data_o (q_entry[d]),
        .level_o   (level)
    );

    logic unused_level;
    assign unused_level = ^level;
  end

  // ------------------------------------------------------------------------------------------
  // Decode stage: destination select from the stored match vectors, registered.
  // ------------------------------------------------------------------------------------------
  logic [NumDir-1:0][NumRegions-1:0] dec_match;
  logic [NumDir-1:0]                 dec_hit;
  logic [NumDir-1:0][     NodeW-1:0] dec_dest;
  dec_t [NumDir-1:0]                 dec_d;
  dec_t [NumDir-1:0]                 dec_q;
  logic [NumDir-1:0]                 dec_valid_q;
  logic [NumDir-1:0]                 dec_valid_d;

  always_comb begin : decode_match
    for (int unsigned d = 0; d < NumDir; d++) dec_match[d] = q_entry[d].match;
  end

  ori_ni_mi_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .addr_i    (port_addr),
      .match_o   (port_match),
      .match_i   (dec_match),
      .hit_o     (dec_hit),
      .dest_o    (dec_dest),
      .node_req_i(node_req_i),
      .node_rsp_o(node_rsp_o)
  );

  // An illegal burst, and with Axi5 a failed address check, is answered SLVERR even where its
  // address also misses. The stored addr_err is read only with Axi5, so without it the bit has
  // no load and synthesis removes it.
  always_comb begin : decode_result
    logic bad;
    for (int unsigned d = 0; d < NumDir; d++) begin
      bad                = q_entry[d].illegal || (Axi5 && q_entry[d].addr_err);
      dec_d[d].ax        = q_entry[d].ax;
      dec_d[d].dest      = dec_dest[d];
      dec_d[d].local_rsp = bad || !dec_hit[d];
      dec_d[d].resp      = bad ? ori_pkg::AxiRespSlverr : ori_pkg::AxiRespDecerr;
      dec_d[d].chk_err   = Axi5 && q_entry[d].addr_err;
      dec_d[d].stamp     = q_entry[d].stamp;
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
  assign empty_o     = !(|q_valid) && !(|dec_valid_q) && !hold_valid_q;

  `ORI_ASSUME(AxValidHeld0, (ax_valid[0] && !ax_ready_o[0]) |=> ax_valid[0], clk_i, rst_ni)
  `ORI_ASSUME(AxValidHeld1, (ax_valid[1] && !ax_ready_o[1]) |=> ax_valid[1], clk_i, rst_ni)
  `ORI_ASSERT(IssueOnlyValid, (issue_i & ~dec_valid_q) == '0, clk_i, rst_ni)
  `ORI_ASSERT(HoldWriteFindsRoom, hold_valid_q |-> q_wr_ready[0], clk_i, rst_ni)
  `ORI_ASSERT(QueueWriteFindsRoom, (q_wr_valid & ~q_wr_ready) == '0, clk_i, rst_ni)
  `ORI_ASSERT(NoTakeWhileHolding, hold_valid_q |-> (ax_take == '0), clk_i, rst_ni)

endmodule
