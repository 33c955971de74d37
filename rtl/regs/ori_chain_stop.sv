// ori_chain_stop: one stop of the status chain, for router index StopId, with two node
// register ports: the NI of that router (offsets 0x000 - 0x3FF) and the router itself
// (0x400 - 0x7FF). HasNi and HasRouter say which of the two exist; an access to an absent
// node, or to an offset from 0x800 up, is answered with err and reaches no node.
// A request word for StopId is taken off the chain (not forwarded) while the stop is idle;
// its node req pulse leaves a register in the cycle after the word arrives, and the response
// word {valid, rsp 1, err, tag, node, addr and write of the request, read data (zero for a
// write)} goes out through chain_o in the cycle after the node's ack. Every other word is
// forwarded through the one chain_o register. A request for StopId that arrives while an
// earlier one is still open here is forwarded unchanged and reaches the master unanswered.
// Forwarding has priority: a response that meets a forwarded word (only after a master
// time-out, when words of two accesses are on the chain) waits in a one-entry hold register.
// Latency: one cycle per stop for a forwarded word or an err answered by the stop; for a node
// access, one cycle to the node req, the node's latency from req to ack, and one cycle.
`include "ori_assert.svh"

module ori_chain_stop #(
    parameter int unsigned StopId    = 0,
    parameter bit          HasRouter = 1'b1,
    parameter bit          HasNi     = 1'b1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Status chain: from the previous stop (or the master), to the next stop (or the master)
    input  ori_pkg::chain_t    chain_i,
    output ori_pkg::chain_t    chain_o,
    // Node register port of the router (offsets 0x400 - 0x7FF)
    output ori_pkg::node_req_t router_req_o,
    input  ori_pkg::node_rsp_t router_rsp_i,
    // Node register port of the NI (offsets 0x000 - 0x3FF)
    output ori_pkg::node_req_t ni_req_o,
    input  ori_pkg::node_rsp_t ni_rsp_i
);

  localparam int unsigned MaxNodeW = ori_pkg::MaxNodeW;
  localparam int unsigned NodeAddrW = ori_pkg::NodeAddrW;
  localparam int unsigned NodeDataW = ori_pkg::NodeDataW;
  // The two top offset bits select the node: 0x000 - 0x3FF NI, 0x400 - 0x7FF router.
  localparam int unsigned SpaceW = 2;
  localparam logic [SpaceW-1:0] SpaceNi = 2'd0;
  localparam logic [SpaceW-1:0] SpaceRouter = 2'd1;
  localparam logic [MaxNodeW-1:0] StopNode = MaxNodeW'(StopId);

  `ORI_ASSERT_INIT(StopIdInRange, StopId < ori_pkg::MaxRouters)
  `ORI_ASSERT_INIT(OffsetFitsNodeAddr, NodeAddrW == 12)

  // Open access: a node req was sent, its ack is awaited (pend), or the response waits for a
  // free chain_o slot (hold).
  logic                            pend_q;
  logic                            pend_d;
  logic                            pend_ni_q;
  logic                            hold_q;
  logic                            hold_d;
  logic                            hold_err_q;
  logic            [NodeDataW-1:0] hold_data_q;
  ori_pkg::chain_t                 acc_q;
  // Node request pulses, one cycle after the take
  logic                            router_req_q;
  logic                            ni_req_q;
  // Chain output register
  logic                            out_valid_q;
  ori_pkg::chain_t                 out_word_q;
  ori_pkg::chain_t                 out_d;

  logic                            for_stop;
  logic                            take;
  logic            [   SpaceW-1:0] space;
  logic                            to_ni;
  logic                            to_router;
  logic                            take_err;
  logic                            forward;
  logic                            node_ack;
  logic                            node_err;
  logic            [NodeDataW-1:0] node_rdata;
  logic                            rsp_err;
  logic            [NodeDataW-1:0] rsp_data;
  logic                            send_rsp;

  // ------------------------------------------------------------------------------------------
  // Take and decode
  // ------------------------------------------------------------------------------------------
  assign for_stop  = chain_i.valid && !chain_i.rsp && (chain_i.node == StopNode);
  assign take      = for_stop && !pend_q && !hold_q;
  assign space     = chain_i.addr[NodeAddrW-1-:SpaceW];
  assign to_ni     = take && HasNi && (space == SpaceNi);
  assign to_router = take && HasRouter && (space == SpaceRouter);
  assign take_err  = take && !to_ni && !to_router;
  assign forward   = chain_i.valid && !take;

  // ------------------------------------------------------------------------------------------
  // Node register ports: req for one cycle, from a register, in the cycle after the take; the
  // access fields come from the request copy loaded at the take, so the node's decode and
  // register write start at a register of this stop.
  // ------------------------------------------------------------------------------------------
  always_comb begin : node_req_out
    router_req_o       = '0;
    router_req_o.req   = router_req_q;
    router_req_o.write = acc_q.write;
    router_req_o.addr  = acc_q.addr;
    router_req_o.wdata = acc_q.data;
    ni_req_o           = '0;
    ni_req_o.req       = ni_req_q;
    ni_req_o.write     = acc_q.write;
    ni_req_o.addr      = acc_q.addr;
    ni_req_o.wdata     = acc_q.data;
  end

  // Only the port that the open access went to is listened to.
  if (HasRouter && HasNi) begin : g_both
    assign node_ack   = pend_q && (pend_ni_q ? ni_rsp_i.ack : router_rsp_i.ack);
    assign node_err   = pend_ni_q ? ni_rsp_i.err : router_rsp_i.err;
    assign node_rdata = pend_ni_q ? ni_rsp_i.rdata : router_rsp_i.rdata;
  end else if (HasRouter) begin : g_router
    logic unused_ni_rsp;
    assign unused_ni_rsp = ^ni_rsp_i;
    assign node_ack      = pend_q && router_rsp_i.ack;
    assign node_err      = router_rsp_i.err;
    assign node_rdata    = router_rsp_i.rdata;
  end else if (HasNi) begin : g_ni
    logic unused_router_rsp;
    assign unused_router_rsp = ^router_rsp_i;
    assign node_ack          = pend_q && ni_rsp_i.ack;
    assign node_err          = ni_rsp_i.err;
    assign node_rdata        = ni_rsp_i.rdata;
  end else begin : g_none
    logic unused_rsp;
    assign unused_rsp = (^router_rsp_i) ^ (^ni_rsp_i) ^ pend_ni_q;
    assign node_ack   = 1'b0;
    assign node_err   = 1'b0;
    assign node_rdata = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Open access state
  // ------------------------------------------------------------------------------------------
  always_comb begin : pend_next
    pend_d = pend_q;
    if (to_ni || to_router) pend_d = 1'b1;
    else if (node_ack) pend_d = 1'b0;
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
      pend_q       <= 1'b0;
      hold_q       <= 1'b0;
      router_req_q <= 1'b0;
      ni_req_q     <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      pend_q       <= pend_d;
      hold_q       <= hold_d;
      router_req_q <= to_router;
      ni_req_q     <= to_ni;
      out_valid_q  <= out_d.valid;
    end
  end

  // Datapath registers, loaded by their events; none is read before it is loaded.
  always_ff @(posedge clk_i) begin : acc_reg
    if (to_ni || to_router) begin
      acc_q     <= chain_i;
      pend_ni_q <= to_ni;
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
  `ORI_ASSERT_ONEHOT0(OneNodeReq, {router_req_o.req, ni_req_o.req}, clk_i, rst_ni)
  `ORI_ASSERT(ReqWhileOpen, router_req_q || ni_req_q |-> pend_q, clk_i, rst_ni)
  `ORI_ASSERT(RspAfterAck, send_rsp |=> chain_o.valid && chain_o.rsp, clk_i, rst_ni)
  `ORI_ASSERT(NoHoldWhilePending, hold_q |-> !pend_q, clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ChainValidKnown, chain_i.valid, clk_i, rst_ni)
  if (HasRouter) begin : g_router_check
    `ORI_ASSERT(RouterAckOnlyOpen, router_rsp_i.ack |-> pend_q && !pend_ni_q && !router_req_q,
                clk_i, rst_ni)
  end
  if (HasNi) begin : g_ni_check
    `ORI_ASSERT(NiAckOnlyOpen, ni_rsp_i.ack |-> pend_q && pend_ni_q && !ni_req_q, clk_i, rst_ni)
  end

endmodule
