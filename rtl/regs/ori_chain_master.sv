// ori_chain_master: master of the status chain, behind the node register window of ori_cfg.
// A req pulse sends one request word {tag, node, addr, write, data} on chain_o; the master is
// busy until its response word (valid, rsp, same tag, node, addr and write) arrives on
// chain_i; with err when its own request word returns unanswered (no stop took it); or with
// err after TimeoutCycles = 64 + 4 * NumStops cycles without either. The caller (the register
// block's external interface) starts an access only while none is in flight.
// The tag flips when an access ends by time-out, so the late response of that access differs
// from every later request until the next time-out. Every other word that returns on chain_i
// is dropped.
// Latency: chain_o is a register, the request word leaves the cycle after req; ack_o is a
// one-cycle pulse from a flop in the cycle after the ending word arrives (or after the
// time-out's last cycle); err_o, timeout_o, unanswered_o and rdata_o are valid with ack_o
// (rdata_o zero on a write and on every error).
`include "ori_assert.svh"

module ori_chain_master #(
    parameter int unsigned NumStops = 16
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Access request, one at a time (fields valid with req_i)
    input  logic                                     req_i,         // one-cycle pulse
    input  logic                                     write_i,       // 1 write, 0 read
    input  logic            [ ori_pkg::MaxNodeW-1:0] node_i,
    input  logic            [ori_pkg::NodeAddrW-1:0] addr_i,
    input  logic            [ori_pkg::NodeDataW-1:0] wdata_i,
    // Access completion: one-cycle ack with its error kind and read data
    output logic                                     ack_o,
    output logic                                     err_o,         // any of the kinds below
    output logic                                     node_err_o,    // a stop or node said err
    output logic                                     timeout_o,     // no answer in time
    output logic                                     unanswered_o,  // no stop took the request
    output logic            [ori_pkg::NodeDataW-1:0] rdata_o,
    // Access in flight (from req_i until ack_o)
    output logic                                     busy_o,
    // Status chain: to the first stop, from the last
    output ori_pkg::chain_t                          chain_o,
    input  ori_pkg::chain_t                          chain_i
);

  localparam int unsigned TimeoutCycles = 64 + 4 * NumStops;
  localparam int unsigned TimerW = $clog2(TimeoutCycles + 1);
  localparam logic [TimerW-1:0] TimerLoad = TimerW'(TimeoutCycles - 1);

  `ORI_ASSERT_INIT(StopsInRange, (NumStops >= 1) && (NumStops <= ori_pkg::MaxRouters))

  logic                                     busy_q;
  logic                                     busy_d;
  logic                                     ack_q;
  logic                                     node_err_q;
  logic                                     timeout_q;
  logic                                     unanswered_q;
  logic                                     tag_q;
  logic                                     tag_d;
  logic            [            TimerW-1:0] timer_q;
  logic            [            TimerW-1:0] timer_d;
  logic            [ori_pkg::NodeDataW-1:0] rdata_q;
  logic            [ori_pkg::NodeDataW-1:0] rdata_d;
  // Outstanding access: the request word as sent, compared with the returning words.
  ori_pkg::chain_t                          req_word;
  logic                                     req_valid_q;
  ori_pkg::chain_t                          req_q;

  logic                                     start;
  logic                                     own_word;
  logic                                     rsp_match;
  logic                                     unanswered;
  logic                                     timeout;
  logic                                     finish;

  // ------------------------------------------------------------------------------------------
  // Start, completion and time-out
  // ------------------------------------------------------------------------------------------
  assign start = req_i;

  // A word of the outstanding access: the stop keeps tag, node, addr and write of the request
  // in its response, so a late response of an earlier access to another register, or of an
  // access that timed out since the last tag change, never ends the current one.
  assign own_word = busy_q && chain_i.valid && (chain_i.tag == req_q.tag) &&
      (chain_i.node == req_q.node) && (chain_i.addr == req_q.addr) &&
      (chain_i.write == req_q.write);
  assign rsp_match = own_word && chain_i.rsp;
  // The request word itself came back: no stop took it (a node index beyond the stops, or a
  // stop still open with an earlier access), so no response can follow.
  assign unanswered = own_word && !chain_i.rsp;
  assign timeout = busy_q && !own_word && (timer_q == '0);
  assign finish = own_word || timeout;

  always_comb begin : req_word_build
    req_word       = '0;
    req_word.valid = 1'b1;
    req_word.rsp   = 1'b0;
    req_word.write = write_i;
    req_word.tag   = tag_q;
    req_word.node  = node_i;
    req_word.addr  = addr_i;
    req_word.data  = write_i ? wdata_i : '0;
  end

  // ------------------------------------------------------------------------------------------
  // Busy, tag, timer and completion next state
  // ------------------------------------------------------------------------------------------
  always_comb begin : busy_next
    busy_d = busy_q;
    if (start) busy_d = 1'b1;
    else if (finish) busy_d = 1'b0;
  end

  // Only a time-out leaves a response on its way (the stop may still answer), so only a
  // time-out changes the tag.
  always_comb begin : tag_next
    tag_d = tag_q;
    if (timeout) tag_d = !tag_q;
  end

  always_comb begin : timer_next
    timer_d = timer_q;
    if (start) timer_d = TimerLoad;
    else if (busy_q && (timer_q != '0)) timer_d = timer_q - TimerW'(1);
  end

  // Read data of a good read response; zero for a write and for every error.
  always_comb begin : rdata_next
    rdata_d = '0;
    if (rsp_match && !chain_i.err && !req_q.write) rdata_d = chain_i.data;
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      ack_q        <= 1'b0;
      node_err_q   <= 1'b0;
      timeout_q    <= 1'b0;
      unanswered_q <= 1'b0;
      tag_q        <= 1'b0;
      timer_q      <= '0;
      req_valid_q  <= 1'b0;
    end else begin
      busy_q       <= busy_d;
      ack_q        <= finish;
      node_err_q   <= rsp_match && chain_i.err;
      timeout_q    <= timeout;
      unanswered_q <= unanswered;
      tag_q        <= tag_d;
      timer_q      <= timer_d;
      req_valid_q  <= start;
    end
  end

  // Datapath: the request word is loaded on start, the read data at the end of an access.
  always_ff @(posedge clk_i) begin : req_reg
    if (start) req_q <= req_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rdata_reg
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (finish) begin
      rdata_q <= rdata_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs: the request word is on chain_o for exactly one cycle.
  // ------------------------------------------------------------------------------------------
  always_comb begin : chain_out
    chain_o       = req_q;
    chain_o.valid = req_valid_q;
  end

  assign busy_o       = busy_q;
  assign ack_o        = ack_q;
  assign node_err_o   = node_err_q;
  assign timeout_o    = timeout_q;
  assign unanswered_o = unanswered_q;
  assign err_o        = node_err_q || timeout_q || unanswered_q;
  assign rdata_o      = rdata_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT(RequestWhileBusy, chain_o.valid |-> busy_q, clk_i, rst_ni)
  `ORI_ASSERT(RequestIsRequest, chain_o.valid |-> !chain_o.rsp, clk_i, rst_ni)
  `ORI_ASSERT(StartOnlyWhenIdle, start |-> !busy_q, clk_i, rst_ni)
  `ORI_ASSERT(AckEndsBusy, ack_q |-> !busy_q, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(OneErrKind, {node_err_q, timeout_q, unanswered_q}, clk_i, rst_ni)
  `ORI_ASSERT(ErrOnlyWithAck, err_o |-> ack_q, clk_i, rst_ni)
  `ORI_ASSERT(BusyEnds, busy_q |-> ##[0:TimeoutCycles] !busy_q, clk_i, rst_ni)
  `ORI_ASSERT(TagOnlyOnTimeout, !timeout |=> $stable(tag_q), clk_i, rst_ni)
  `ORI_ASSERT_KNOWN(ChainValidKnown, chain_i.valid, clk_i, rst_ni)

endmodule
