// tb: router link-retry bench top. One ori_router of configuration CfgIdx with link_retry = 1
// (ori_lr_cfg_pkg), router RouterId. Every present input port is fed by an ori_link_sender of
// the bench (lookahead 1, depth Cfg.vc_depth, the router's input buffers) and every present
// output port ends in an ori_link_receiver of the bench (depth Cfg.ni_depth on Local,
// Cfg.vc_depth elsewhere, as the router's credit counters start), each link through a wire
// model that XORs the bench's flips onto both codewords and the flit. The bench receivers'
// hdr_bad_i comes from the bench's SECDED header check. The classes of ori_lrr_tb_pkg drive
// traffic, flips and buffer departures through ori_lrr_if and check exactly-once delivery with
// the router bench's scoreboard. +clkgate enables the router's clock gate from time 0,
// +late_clkgate from cycle 20. Watchdog of MaxCycles.
`include "ori_typedef.svh"
`include "ori_lr_tx_credits.svh"

module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter int unsigned MaxCycles = 400000
);
  import ori_tb_flit_pkg::*;
  import ori_lrr_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_lr_cfg_pkg::lr_cfg(CfgIdx);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  `ORI_TYPEDEF_NOC(tb, Cfg)

  localparam int unsigned FlitW = $bits(tb_flit_t);
  localparam int unsigned CtrlW = $bits(tb_link_fwd_t) - FlitW;
  localparam int unsigned BwdW = $bits(tb_link_bwd_t) - ori_pkg::num_vc(Cfg);
  localparam int unsigned HdrW = $bits(tb_hdr_t);
  localparam int unsigned HdrCwW = HdrW + ori_pkg::hdr_chk_w(Cfg);
  localparam int unsigned PlCwW = FlitW - HdrCwW;
  localparam int unsigned NodeW = ori_pkg::node_w(Cfg);

  logic clk;
  logic clkgate_en;
  initial clk = 1'b0;
  // +clkgate: the router's clock gate enabled from time 0 (router document, "Clock gating"),
  // so that the link layer's busy terms must wake it; +late_clkgate: enabled from cycle 20,
  // after the reset.
  initial begin
    clkgate_en = $test$plusargs("clkgate");
    if ($test$plusargs("late_clkgate")) begin
      repeat (20) @(posedge clk);
      clkgate_en = 1'b1;
    end
  end
  always #1ns clk = ~clk;

  ori_lrr_if lr (.clk_i(clk));

  tb_link_fwd_t        [NumPorts-1:0] in_tx_fwd;  // bench sender link register
  tb_link_fwd_t        [NumPorts-1:0] in_fwd;  // router input, after the wire
  tb_link_bwd_t        [NumPorts-1:0] in_bwd;  // router backward register
  tb_link_bwd_t        [NumPorts-1:0] in_bwd_wire;
  tb_link_fwd_t        [NumPorts-1:0] out_fwd;  // router output link register
  tb_link_fwd_t        [NumPorts-1:0] out_fwd_wire;
  tb_link_bwd_t        [NumPorts-1:0] out_bwd;  // bench receiver backward register
  tb_link_bwd_t        [NumPorts-1:0] out_bwd_wire;
  logic                [NumPorts-1:0] out_hdr_bad;
  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_rx_evt;
  ori_pkg::link_evt_t  [NumPorts-1:0] rtr_tx_evt;
  ori_pkg::link_perf_t [NumPorts-1:0] rtr_perf;

  ori_router #(
      .Cfg       (Cfg),
      .PortEn    (PortEn),
      .hdr_t     (tb_hdr_t),
      .flit_t    (tb_flit_t),
      .link_fwd_t(tb_link_fwd_t),
      .link_bwd_t(tb_link_bwd_t)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (lr.rst_n),
      .strap_i            (ori_strap_pkg::router_strap(Cfg, RouterId)),
      .in_fwd_i           (in_fwd),
      .in_bwd_o           (in_bwd),
      .out_fwd_o          (out_fwd),
      .out_bwd_i          (out_bwd_wire),
      .node_req_i         ('0),
      .node_rsp_o         (),
      .hdr_err_o          (lr.hdr_err),
      .pl_err_o           (lr.pl_err),
      .inj_i              ('0),
      .inj_fire_o         (),
      .link_rx_evt_o      (rtr_rx_evt),
      .link_tx_evt_o      (rtr_tx_evt),
      .link_perf_o        (rtr_perf),
      .link_inj_i         ('0),
      .link_inj_fwd_fire_o(),
      .link_inj_bwd_fire_o(),
      .clkgate_en_i       (clkgate_en),
      .scan_mode_i        (1'b0),
      .scan_en_i          (1'b0),
      .perf_o             (),
      .gated_o            (lr.gated)
  );

  assign lr.rtr_rx_evt  = rtr_rx_evt;
  assign lr.rtr_tx_evt  = rtr_tx_evt;
  assign lr.rtr_tx_perf = rtr_perf;

  logic [MaxChkW-1:0] hcol[HdrCwW];
  initial begin
    for (int unsigned b = 0; b < HdrCwW; b++) hcol[b] = MaxChkW'(secded_col(HdrW, b));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    if (PortEn[p]) begin : g_on
      // Input link p: bench sender -> wire -> router
      ori_link_sender #(
          .Cfg       (Cfg),
          .Depth     (Cfg.vc_depth),
          .Lookahead (1),
          .flit_t    (tb_flit_t),
          .link_fwd_t(tb_link_fwd_t),
          .link_bwd_t(tb_link_bwd_t)
      ) u_in_tx (
          .clk_i          (clk),
          .rst_ni         (lr.rst_n),
          .consume_i      (lr.in_consume[p]),
          .credit_avail_o (lr.in_avail[p]),
          .nxt_valid_i    (lr.in_nxt_valid[p]),
          .nxt_flit_i     (tb_flit_t'(lr.in_nxt_flit[p][FlitW-1:0])),
          .flit_flip_i    ('0),
          .enter_valid_o  (),
          .link_inj_i     ('0),
          .link_inj_fire_o(),
          .out_fwd_o      (in_tx_fwd[p]),
          .out_bwd_i      (in_bwd_wire[p]),
          .evt_o          (lr.in_tx_evt[p]),
          .perf_o         (lr.in_tx_perf[p]),
          .busy_o         ()
      );

      always_comb begin : in_wire
        in_fwd[p] = in_tx_fwd[p];
        in_fwd[p].flit = in_tx_fwd[p].flit ^ tb_flit_t'(lr.in_flit_mask[p][FlitW-1:0]);
        {in_fwd[p].lnk, in_fwd[p].valid} = {in_tx_fwd[p].lnk, in_tx_fwd[p].valid} ^
            lr.in_ctrl_mask[p][CtrlW-1:0];
        in_bwd_wire[p] = in_bwd[p];
        in_bwd_wire[p].lnk = in_bwd[p].lnk ^ lr.in_bwd_mask[p][BwdW-1:0];
      end
      assign lr.in_tx_valid[p] = in_tx_fwd[p].valid;
      for (genvar v = 0; v < NumVc; v++) begin : g_cred
        assign lr.in_credits[p][v] = 8'(`ORI_LR_TX_CREDITS(u_in_tx, v));
      end

      // Output link p: router -> wire -> bench receiver
      always_comb begin : out_wire
        out_fwd_wire[p] = out_fwd[p];
        out_fwd_wire[p].flit = out_fwd[p].flit ^ tb_flit_t'(lr.out_flit_mask[p][FlitW-1:0]);
        {out_fwd_wire[p].lnk, out_fwd_wire[p].valid} = {out_fwd[p].lnk, out_fwd[p].valid} ^
            lr.out_ctrl_mask[p][CtrlW-1:0];
        out_bwd_wire[p] = out_bwd[p];
        out_bwd_wire[p].lnk = out_bwd[p].lnk ^ lr.out_bwd_mask[p][BwdW-1:0];
      end

      always_comb begin : out_hdr_check
        logic [ HdrCwW-1:0] cw;
        logic [MaxChkW-1:0] syn;
        logic               single;
        logic [        1:0] vc_idx;
        cw     = HdrCwW'(out_fwd_wire[p].flit >> PlCwW);
        syn    = '0;
        single = 1'b0;
        vc_idx = '0;
        for (int unsigned b = 0; b < HdrCwW; b++) if (cw[b]) syn ^= hcol[b];
        for (int unsigned b = 0; b < HdrCwW; b++) begin
          if (syn != '0 && syn == hcol[b]) begin
            cw[b]  = ~cw[b];
            single = 1'b1;
          end
        end
        for (int unsigned v = 0; v < NumVc; v++) if (out_fwd_wire[p].valid[v]) vc_idx = 2'(v);
        out_hdr_bad[p] = (syn != '0 && !single) || (cw[2*NodeW+:2] != vc_idx);
      end

      ori_link_receiver #(
          .Cfg       (Cfg),
          .Depth     ((p == int'(ori_pkg::PortLocal)) ? Cfg.ni_depth : Cfg.vc_depth),
          .flit_t    (tb_flit_t),
          .link_fwd_t(tb_link_fwd_t),
          .link_bwd_t(tb_link_bwd_t)
      ) u_out_rx (
          .clk_i          (clk),
          .rst_ni         (lr.rst_n),
          .in_fwd_i       (out_fwd_wire[p]),
          .hdr_bad_i      (out_hdr_bad[p]),
          .acc_o          (lr.out_acc[p]),
          .leave_i        (lr.out_leave[p]),
          .disc_i         ('0),
          .in_bwd_o       (out_bwd[p]),
          .link_inj_i     ('0),
          .link_inj_fire_o(),
          .evt_o          (lr.out_rx_evt[p]),
          .busy_o         ()
      );
      assign lr.out_valid[p] = out_fwd_wire[p].valid;
      // Probe: the flit the router's crossbar hands to the sender of output p.
      tb_flit_t             xbar_flit;
      logic     [NumVc-1:0] xbar_valid;
      assign xbar_flit           = dut.g_out[p].g_present.u_output.g_lnk.u_link_sender.nxt_flit_i;
      assign xbar_valid          = dut.g_out[p].g_present.u_output.g_lnk.u_link_sender.nxt_valid_i;
      assign lr.rtr_out_valid[p] = xbar_valid;
      assign lr.rtr_out_flit[p]  = flit_vec_t'(xbar_flit);
      assign lr.out_flit[p]      = flit_vec_t'(out_fwd_wire[p].flit);
    end else begin : g_off
      assign in_fwd[p]           = '0;
      assign out_bwd_wire[p]     = '0;
      assign lr.in_avail[p]      = '0;
      assign lr.in_tx_valid[p]   = '0;
      assign lr.in_tx_evt[p]     = '0;
      assign lr.in_tx_perf[p]    = '0;
      assign lr.in_credits[p]    = '0;
      assign lr.out_acc[p]       = 1'b0;
      assign lr.out_valid[p]     = '0;
      assign lr.rtr_out_valid[p] = '0;
      assign lr.rtr_out_flit[p]  = '0;
      assign lr.out_flit[p]      = '0;
      assign lr.out_rx_evt[p]    = '0;
    end
  end

  initial begin
    ori_lrr_env  env;
    ori_lrr_test t;
    string       name;
    // Reset from time 0: the first clock edge, at 1 ns, finds the router in reset whatever its
    // random initial state.
    lr.rst_n = 1'b0;
    #1;
    name = $sformatf("cfg%0d_r%0d", CfgIdx, RouterId);
    env  = new(CfgIdx, RouterId, PortEn, lr);
    t    = new(env, name);
    t.run();
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", MaxCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
