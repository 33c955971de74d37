// ori_link_tx: link transmit register of an output port (flit document, "Link"). The next
// link word fwd_i = {flit, valid} is registered onto fwd_o, so flit and one-hot0 valid reach
// the receiver as flop outputs. valid is control state (reset to zero, loaded every cycle);
// the flit is a datapath register without reset, loaded only in a cycle with a valid bit set,
// so it holds its last value while the link is idle and nothing reads it then.
// Latency: one cycle. No handshake: the sender's credit counters decide what is sent.
`include "ori_assert.svh"

module ori_link_tx #(
    parameter type link_fwd_t = logic
) (
    // Clock and reset
    input  logic      clk_i,
    input  logic      rst_ni,
    // Next link word
    input  link_fwd_t fwd_i,
    // Link register
    output link_fwd_t fwd_o
);

  localparam int unsigned NumVc = $bits(fwd_i.valid);
  localparam int unsigned FlitW = $bits(fwd_i.flit);

  // The link-layer field (one constant bit without the link layer) is driven 0.
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == FlitW + NumVc + $bits(fwd_i.lnk))

  logic [NumVc-1:0] valid_q;
  logic [FlitW-1:0] flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_reg
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= fwd_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin : flit_reg
    if (|fwd_i.valid) begin
      flit_q <= fwd_i.flit;
    end
  end

  always_comb begin : link_out
    fwd_o       = '0;
    fwd_o.flit  = flit_q;
    fwd_o.valid = valid_q;
  end

  logic unused_lnk;
  assign unused_lnk = ^fwd_i.lnk;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(ValidInOnehot, fwd_i.valid, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(ValidOutOnehot, valid_q, clk_i, rst_ni)

endmodule
