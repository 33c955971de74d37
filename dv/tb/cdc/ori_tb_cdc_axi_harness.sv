// ori_tb_cdc_axi_harness: the clocks, channel interfaces and ori_axi_cdc instance of the AXI
// clock-crossing benches (edge-compute configuration, the bundles of ori_tb_cdc_axi_pkg).
// Endpoint and NoC clocks run at the periods on the ports (picoseconds, even; read every half
// period, so a bench may change them between phases), each from a random start phase. The
// five AXI channels map onto ori_tb_cdc_chan_if instances (aw_if, w_if, b_if, ar_if, r_if:
// source on the manager side for AW, W, AR, on the subordinate side for B, R), which the
// bench's channel classes drive through hierarchical references. Resets and quiesce pins come
// from the bench; the AXI bundles on both sides are visible to the bench's monitors.
module ori_tb_cdc_axi_harness #(
    parameter bit EpIsManager = 1'b1
) (
    // Clock periods in ps
    input  int unsigned ep_period_ps,
    input  int unsigned noc_period_ps,
    // Clocks, generated here
    output logic        ep_clk,
    output logic        noc_clk,
    output logic        mgr_clk,
    output logic        sub_clk,
    // Pin resets
    input  logic        ep_rst_n,
    input  logic        noc_rst_n,
    // Quiesce
    input  logic        ep_qreq,
    output logic        ep_qack,
    input  logic        noc_qreq_in,
    output logic        noc_qreq_out,
    input  logic        noc_qack
);
  localparam int unsigned MinPhasePs = 100;

  import ori_tb_cdc_axi_pkg::*;

  // The AXI bundles on both sides of the crossing, for monitors
  tb_axi_req_t mgr_req;
  tb_axi_rsp_t mgr_rsp;
  tb_axi_req_t sub_req;
  tb_axi_rsp_t sub_rsp;

  initial begin : gen_ep_clk
    ep_clk = 1'b0;
    #((MinPhasePs + $urandom_range(ep_period_ps)) * 1ps);
    forever #((ep_period_ps / 2) * 1ps) ep_clk = ~ep_clk;
  end

  initial begin : gen_noc_clk
    noc_clk = 1'b0;
    #((MinPhasePs + $urandom_range(noc_period_ps)) * 1ps);
    forever #((noc_period_ps / 2) * 1ps) noc_clk = ~noc_clk;
  end

  assign mgr_clk = EpIsManager ? ep_clk : noc_clk;
  assign sub_clk = EpIsManager ? noc_clk : ep_clk;

  // Channels: AW, W, AR from the manager side to the subordinate side; B, R back.
  ori_tb_cdc_chan_if #(
      .Width(AwW)
  ) aw_if (
      .src_clk(mgr_clk),
      .dst_clk(sub_clk)
  );
  ori_tb_cdc_chan_if #(
      .Width(WW)
  ) w_if (
      .src_clk(mgr_clk),
      .dst_clk(sub_clk)
  );
  ori_tb_cdc_chan_if #(
      .Width(BW)
  ) b_if (
      .src_clk(sub_clk),
      .dst_clk(mgr_clk)
  );
  ori_tb_cdc_chan_if #(
      .Width(ArW)
  ) ar_if (
      .src_clk(mgr_clk),
      .dst_clk(sub_clk)
  );
  ori_tb_cdc_chan_if #(
      .Width(RW)
  ) r_if (
      .src_clk(sub_clk),
      .dst_clk(mgr_clk)
  );

  always_comb begin
    mgr_req          = '0;
    mgr_req.aw       = tb_axi_aw_chan_t'(aw_if.src_data);
    mgr_req.aw_valid = aw_if.src_valid;
    mgr_req.w        = tb_axi_w_chan_t'(w_if.src_data);
    mgr_req.w_valid  = w_if.src_valid;
    mgr_req.b_ready  = b_if.dst_ready;
    mgr_req.ar       = tb_axi_ar_chan_t'(ar_if.src_data);
    mgr_req.ar_valid = ar_if.src_valid;
    mgr_req.r_ready  = r_if.dst_ready;
  end

  always_comb begin
    sub_rsp          = '0;
    sub_rsp.aw_ready = aw_if.dst_ready;
    sub_rsp.w_ready  = w_if.dst_ready;
    sub_rsp.ar_ready = ar_if.dst_ready;
    sub_rsp.b        = tb_axi_b_chan_t'(b_if.src_data);
    sub_rsp.b_valid  = b_if.src_valid;
    sub_rsp.r        = tb_axi_r_chan_t'(r_if.src_data);
    sub_rsp.r_valid  = r_if.src_valid;
  end

  assign aw_if.src_ready = mgr_rsp.aw_ready;
  assign w_if.src_ready  = mgr_rsp.w_ready;
  assign ar_if.src_ready = mgr_rsp.ar_ready;
  assign b_if.dst_valid  = mgr_rsp.b_valid;
  assign b_if.dst_data   = mgr_rsp.b;
  assign r_if.dst_valid  = mgr_rsp.r_valid;
  assign r_if.dst_data   = mgr_rsp.r;
  assign aw_if.dst_valid = sub_req.aw_valid;
  assign aw_if.dst_data  = sub_req.aw;
  assign w_if.dst_valid  = sub_req.w_valid;
  assign w_if.dst_data   = sub_req.w;
  assign ar_if.dst_valid = sub_req.ar_valid;
  assign ar_if.dst_data  = sub_req.ar;
  assign b_if.src_ready  = sub_req.b_ready;
  assign r_if.src_ready  = sub_req.r_ready;

  ori_axi_cdc #(
      .Cfg        (Cfg),
      .EpIsManager(EpIsManager),
      // Every field crosses, the AXI5 ones included, so the bench compares whole channels
      .Axi5       (1'b1),
      .aw_chan_t  (tb_axi_aw_chan_t),
      .w_chan_t   (tb_axi_w_chan_t),
      .b_chan_t   (tb_axi_b_chan_t),
      .ar_chan_t  (tb_axi_ar_chan_t),
      .r_chan_t   (tb_axi_r_chan_t),
      .axi_req_t  (tb_axi_req_t),
      .axi_rsp_t  (tb_axi_rsp_t)
  ) i_dut (
      .ep_clk_i     (ep_clk),
      .ep_rst_ni    (ep_rst_n),
      .noc_clk_i    (noc_clk),
      .noc_rst_ni   (noc_rst_n),
      .scan_mode_i  (1'b0),
      .ep_qreq_i    (ep_qreq),
      .ep_qack_o    (ep_qack),
      .noc_qreq_i   (noc_qreq_in),
      .noc_qreq_o   (noc_qreq_out),
      .noc_qack_i   (noc_qack),
      .axi_mgr_req_i(mgr_req),
      .axi_mgr_rsp_o(mgr_rsp),
      .axi_sub_req_o(sub_req),
      .axi_sub_rsp_i(sub_rsp)
  );
endmodule
