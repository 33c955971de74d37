// ori_router_output: one output port of the router.
// Stage 1 (end): the used switch grant of this port is registered as a one-hot select over
// the input ports (sel_q) and the one-hot output VC (vc_q); the flit itself waits in the
// granted input port's stage-1 register.
// Stage 2: the crossbar (ori_onehot_mux) selects the checked stage-1 flit of the selected
// input port into the output link register (ori_link_tx: flit and one-hot valid are flop
// outputs on out_fwd_o).
// Credits: one ori_credit_counter per VC, reset to the receiver's buffer depth (Cfg.ni_depth on
// the Local port, Cfg.vc_depth elsewhere), decremented by a used switch grant in stage 1 and
// incremented by a credit on out_bwd_i, which is usable in the cycle it arrives
// (credit_avail_o is combinational from out_bwd_i).
`include "ori_assert.svh"

module ori_router_output #(
    parameter  ori_pkg::cfg_t  Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter  ori_pkg::port_e OutPort    = ori_pkg::PortLocal,
    parameter  type            flit_t     = logic,
    parameter  type            link_fwd_t = logic,
    parameter  type            link_bwd_t = logic,
    localparam int unsigned    NumPorts   = ori_pkg::NumPorts,
    localparam int unsigned    NumVc      = ori_pkg::num_vc(Cfg)
) (
    // Clock and reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Switch allocation of this output port (stage 1)
    input  logic      [NumPorts-1:0] sel_i,           // used grant, one-hot0 over inputs
    input  logic      [   NumVc-1:0] consume_i,       // output VC of the grant
    output logic      [   NumVc-1:0] credit_avail_o,  // a credit for each output VC
    // Checked stage-1 flits of all input ports (stage 2)
    input  flit_t     [NumPorts-1:0] st2_flit_i,
    // Output link
    output link_fwd_t                out_fwd_o,
    input  link_bwd_t                out_bwd_i
);

  localparam int unsigned Depth = (OutPort == ori_pkg::PortLocal) ? Cfg.ni_depth : Cfg.vc_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  `ORI_ASSERT_INIT(FlitTypeWidth, $bits(flit_t) == ori_pkg::flit_w(Cfg))
  `ORI_ASSERT_INIT(LinkFwdTypeWidth, $bits(link_fwd_t) == ori_pkg::flit_w(Cfg) + NumVc)
  `ORI_ASSERT_INIT(LinkBwdTypeWidth, $bits(link_bwd_t) == NumVc)

  // ------------------------------------------------------------------------------------------
  // Credit counters
  // ------------------------------------------------------------------------------------------
  logic [NumVc-1:0]             credit_ret;
  logic [NumVc-1:0]             credit_full;
  logic [NumVc-1:0][CountW-1:0] credit_count;

  assign credit_ret = out_bwd_i.credit;

  for (genvar v = 0; v < NumVc; v++) begin : g_credit
    ori_credit_counter #(
        .Depth(Depth)
    ) u_credit (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .consume_i(consume_i[v]),
        .return_i (credit_ret[v]),
        .avail_o  (credit_avail_o[v]),
        .full_o   (credit_full[v]),
        .count_o  (credit_count[v])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Crossbar select register (end of stage 1)
  // ------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] sel_q;
  logic [   NumVc-1:0] vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sel_reg
    if (!rst_ni) begin
      sel_q <= '0;
      vc_q  <= '0;
    end else begin
      sel_q <= sel_i;
      vc_q  <= consume_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Crossbar and output link register (stage 2)
  // ------------------------------------------------------------------------------------------
  flit_t     xbar_flit;
  link_fwd_t link_d;

  ori_onehot_mux #(
      .NumIn (NumPorts),
      .data_t(flit_t)
  ) u_crossbar (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sel_i (sel_q),
      .data_i(st2_flit_i),
      .data_o(xbar_flit)
  );

  // The flit register loads when a VC bit is set, which is exactly when sel_q is nonzero
  // (both register the same used grant).
  always_comb begin : link_next
    link_d       = '0;
    link_d.flit  = xbar_flit;
    link_d.valid = vc_q;
  end

  ori_link_tx #(
      .link_fwd_t(link_fwd_t)
  ) u_link_tx (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .fwd_i (link_d),
      .fwd_o (out_fwd_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  `ORI_ASSERT_ONEHOT0(SelOnehot, sel_i, clk_i, rst_ni)
  `ORI_ASSERT_ONEHOT0(ConsumeOnehot, consume_i, clk_i, rst_ni)
  `ORI_ASSERT(SelWithVc, (|sel_i) == (|consume_i), clk_i, rst_ni)
  `ORI_ASSERT(SelQWithVcQ, (|sel_q) == (|vc_q), clk_i, rst_ni)
  for (genvar v = 0; v < NumVc; v++) begin : g_credit_assert
    // A stage-1 register is loaded only with a credit of its output VC.
    `ORI_ASSERT(ConsumeWithCredit, consume_i[v] |-> credit_avail_o[v], clk_i, rst_ni)
    `ORI_ASSERT(CreditInRange, credit_count[v] <= CountW'(Depth), clk_i, rst_ni)
    `ORI_ASSERT(ReturnOnlyOwed, credit_ret[v] |-> !credit_full[v], clk_i, rst_ni)
  end

endmodule
