// ori_chain_stop: one stop of the status chain, for the index stop_i, with four node
// register ports: the NI of that router (offsets 0x000 - 0x3FF), the router itself (0x400 -
// 0x7FF), the counter node (0x800 - 0xBFF) and the link-layer log (0xC00 - 0xFFF). HasNi,
// HasRouter, HasCnt and HasLink say which exist; an access to an absent node is answered
// with err and reaches no node.
// stop_i is a strap (quasi-static, tied at the top). A request word for stop_i is taken off
// the chain (not forwarded) while the stop is idle; its node req pulse leaves a register in
// the cycle after the word arrives, and the response word {valid, rsp 1, err, tag, node, addr
// and write of the request, read data (zero for a write)} goes out through chain_o in the
// cycle after the node's ack. Every other word is forwarded through the one chain_o register.
// A request for stop_i that arrives while an earlier one is still open here is forwarded
// unchanged and reaches the master unanswered.
// Forwarding has priority: a response that meets a forwarded word (only after a master
// time-out, when words of two accesses are on the chain) waits in a one-entry hold register.
// Latency: one cycle per stop for a forwarded word or an err answered by the stop; for a node
// access, one cycle to the node req, the node's latency from req to ack, and one cycle.
`include "ori_assert.svh"

module ori_chain_stop #(
    parameter bit HasRouter = 1'b1,
    parameter bit HasNi     = 1'b1,
    parameter bit HasCnt    = 1'b0,
    parameter bit HasLink   = 1'b0
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Index of this stop (strap)
    input  logic               [ori_pkg::MaxNodeW-1:0] stop_i,
    // Status chain: from the previous stop (or the master), to the next stop (or the master)
    input  ori_pkg::chain_t                            chain_i,
    output ori_pkg::chain_t                            chain_o,
    // Node register port of the router (offsets 0x400 - 0x7FF)
    output ori_pkg::node_req_t                         router_req_o,
    input  ori_pkg::node_rsp_t                         router_rsp_i,
    // Node register port of the NI (offsets 0x000 - 0x3FF)
    output ori_pkg::node_req_t                         ni_req_o,
    input  ori_pkg::node_rsp_t                         ni_rsp_i,
    // Node register port of the counter node (offsets 0x800 - 0xBFF)
    output ori_pkg::node_req_t                         cnt_req_o,
    input  ori_pkg::node_rsp_t                         cnt_rsp_i,
    // Node register port of the link-layer log (offsets 0xC00 - 0xFFF)
    output ori_pkg::node_req_t                         link_req_o,
    input  ori_pkg::node_rsp_t                         link_rsp_i
);

  localparam int unsigned NodeAddrW = ori_pkg::NodeAddrW;
  localparam int unsigned NodeDataW = ori_pkg::NodeDataW;
  // The two top offset bits select the node: 0x000 - 0x3FF NI, 0x400 - 0x7FF router,
  // 0x800 - 0xBFF counter node, 0xC00 - 0xFFF link-layer log.
  localparam int unsigned SpaceW = 2;
  localparam int unsigned NumNodes = 4;
  localparam int unsigned NodeNi = 0;
  localparam int unsigned NodeRouter = 1;
  localparam int unsigned NodeCnt = 2;
  localparam int unsigned NodeLink = 3;
  localparam logic [NumNodes-1:0] NodeEn = {HasLink, HasCnt, HasRouter, HasNi};

  `ORI_ASSERT_INIT(OffsetFitsNodeAddr, NodeAddrW == 12)
  `ORI_ASSERT_INIT(SpaceSelectsNodes, NumNodes == (1 << SpaceW))
  `ORI_ASSERT(StopStable, $stable(stop_i), clk_i, rst_ni)

  // Open access: a node req was sent, its ack is awaited (pend, pend_sel the node), or the
  // response waits for a free chain_o slot (hold).
  logic                               pend_q;
  logic                               pend_d;
  logic               [ NumNodes-1:0] pend_sel_q;
  logic               [ NumNodes-1:0] pend_sel_d;
  logic                               hold_q;
  logic                               hold_d;
  logic                               hold_err_q;
  logic               [NodeDataW-1:0] hold_data_q;
  ori_pkg::chain_t                    acc_q;
  // Node request pulses, one cycle after the take
  logic               [ NumNodes-1:0] req_q;
  // Chain output register
  logic                               out_valid_q;
  ori_pkg::chain_t                    out_word_q;
  ori_pkg::chain_t                    out_d;

  logic                               for_stop;
  logic                               take;
  logic               [   SpaceW-1:0] space;
  logic               [ NumNodes-1:0] to_node;
  logic                               take_node;
  logic                               take_err;
  logic                               forward;
  ori_pkg::node_rsp_t [ NumNodes-1:0] node_rsp;
  logic               [ NumNodes-1:0] node_acks;
  logic                               node_ack;
  logic                               node_err;
  logic               [NodeDataW-1:0] node_rdata;
  logic                               rsp_err;
  logic               [NodeDataW-1:0] rsp_data;
  logic                               send_rsp;

  // ------------------------------------------------------------------------------------------
  // Take and decode
  // ------------------------------------------------------------------------------------------
  assign for_stop = chain_i.valid && !chain_i.rsp && (chain_i.node == stop_i);
  assign take     = for_stop && !pend_q && !hold_q;
  assign space    = chain_i.addr[NodeAddrW-1-:SpaceW];

  always_comb begin : node_decode
    for (int unsigned n = 0; n < NumNodes; n++) begin
      to_node[n] = take && NodeEn[n] && (space == SpaceW'(n));
    end
  end

  assign take_node = (to_node != '0);
  assign take_err  = take && !take_node;
  assign forward   = chain_i.valid && !take;

  // ------------------------------------------------------------------------------------------
  // Node register ports: req for one cycle, from a register, in the cycle after the take; the
  // access fields come from the request copy loaded at the take, so the node's decode and
  // register write start at a register of this stop.
  // ------------------------------------------------------------------------------------------
  ori_pkg::node_req_t node_req;

  always_comb begin : node_req_out
    node_req         = '0;
    node_req.write   = acc_q.write;
    node_req.addr    = acc_q.addr;
    node_req.wdata   = acc_q.data;
    ni_req_o         = node_req;
    ni_req_o.req     = req_q[NodeNi];
    router_req_o     = node_req;
    router_req_o.req = req_q[NodeRouter];
    cnt_req_o        = node_req;
    cnt_req_o.req    = req_q[NodeCnt];
    link_req_o       = node_req;
    link_req_o.req   = req_q[NodeLink];
  end

  // Only the port that the open access went to is listened to: an AND-OR behind the one-hot
  // node select. Ports of absent nodes are masked by NodeEn (they are never selected).
  // The four response ports are combined by the same AND-OR.
  assign node_rsp[NodeNi]     = ni_rsp_i;
  assign node_rsp[NodeRouter] = router_rsp_i;
  assign node_rsp[NodeCnt]    = cnt_rsp_i;
  assign node_rsp[NodeLink]   = link_rsp_i;

  always_comb begin : node_rsp_select
    node_err   = 1'b0;
    node_rdata = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      node_acks[n] = NodeEn[n] && pend_sel_q[n] && node_rsp[n].ack;
      if (NodeEn[n] && pend_sel_q[n]) begin
        node_err   = node_err | node_rsp[n].err;
        node_rdata = node_rdata | node_rsp[n].rdata;
      end
    end
    node_ack = pend_q && (node_acks != '0);
  end

  // ------------------------------------------------------------------------------------------
  // Open access state
  // ------------------------------------------------------------------------------------------
  always_comb begin : pend_next
    pend_d     = pend_q;
    pend_sel_d = pend_sel_q;
    if (take_node) begin
      pend_d     = 1'b1;
      pend_sel_d = to_node;
    end else if (node_ack) begin
      pend_d     = 1'b0;
      pend_sel_d = '0;
    end
  end

  // The response leaves through chain_o unless a forwarded word takes that slot.
  assign send_rsp = !forward && (node_ack || hold_q);

  always_comb begin : hold_next
    hold_d = hold_q;
    if (node_ack && forward) hold_d = 1'b1;
    else if (send_rsp) hold_d = 1'b0;
  end

  // Response fields: from the node in its ack cycle, else from the hold register.
  always_comb begin : rsp_select
    rsp_err  = hold_q ? hold_err_q : node_err;
    rsp_data = hold_q ? hold_data_q : node_rdata;
    if (acc_q.write) rsp_data = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Chain output next state: forwarded word, immediate err response, or node response. The
  // response keeps valid, tag, node, addr and write of the request.
  // ------------------------------------------------------------------------------------------
  always_comb begin : out_next
    out_d = chain_i;
    if (take_err) begin
      out_d.rsp  = 1'b1;
      out_d.err  = 1'b1;
      out_d.data = '0;
    end else if (!forward) begin
      out_d       = acc_q;
      out_d.valid = send_rsp;
      out_d.rsp   = 1'b1;
      out_d.err   = rsp_err;
      out_d.data  = rsp_data;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      pend_q      <= 1'b0;
      pend_sel_q  <= '0;
      hold_q      <= 1'b0;
      req_q       <= '0;
      out_valid_q <= 1'b0;
    end else begin
      pend_q      <= pend_d;
      pend_sel_q  <= pend_sel_d;
      hold_q      <= hold_d;
      req_q       <= to_node;
      out_valid_q <= out_d.valid;
    end
  end

  // Datapath registers, loaded by their events; none is read before it is loaded.
  always_ff @(posedge clk_i) begin : acc_reg
    if (take_node) begin
      acc_q <= chain_i;
    end
  end

  always_ff @(posedge clk_i) begin : hold_reg
    if (node_ack && forward) begin
      hold_err_q  <= node_err;
      hold_data_q <= node_rdata;
    end
  end

  always_ff @(posedge clk_i) begin : out_word_reg
    if (out_d.valid) out_word_q <= out_d;
  end

  always_comb begin : chain_out
    chain_o       = out_word_q;
    chain_o.valid = out_valid_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(OneNodeReq, req_q, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(OneNodeSelected, pend_sel_q, clk_i, rst_ni)
  `ORI_ASSERT(ReqWhileOpen, (req_q != '0) |-> pend_q && ((req_q & ~pend_sel_q) == '0), clk_i,
              rst_ni)
  `ORI_ASSERT(SelectWhileOpen, pend_q == (pend_sel_q != '0), clk_i, rst_ni)
  `ORI_ASSERT(RspAfterAck, send_rsp |=> chain_o.valid && chain_o.rsp, clk_i, rst_ni)
  `ORI_ASSERT(NoHoldWhilePending, hold_q |-> !pend_q, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ChainValidKnown, chain_i.valid, clk_i, rst_ni)
  for (genvar n = 0; n < NumNodes; n++) begin : g_node_check
    if (NodeEn[n]) begin : g_present
      `ORI_ASSERT(AckOnlyOpen, node_rsp[n].ack |-> pend_q && pend_sel_q[n] && !req_q[n], clk_i,
                  rst_ni)
    end
  end

endmodule
