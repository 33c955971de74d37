// tb (cdc_axi_*): ori_axi_cdc of the edge-compute configuration, endpoint clock EpPeriodPs and
// NoC clock NocPeriodPs with random start phases, EpIsManager 1 (MI) or 0 (SI). Each of the
// five channels has a random source and sink (ori_tb_cdc_chan): random traffic on all five
// at once, in order and without loss; the depth of each channel, counted by filling it with
// its sink stalled (AW, AR, B Cfg.cdc_depth; W at an MI and R at an SI two 16-beat bursts);
// a reset of the endpoint side (and once of the NoC side) with beats in flight while the
// other side keeps running: no beat comes out afterwards, and traffic resumes.
`include "ori_axi_typedef.svh"

module tb #(
    parameter bit          EpIsManager = 1'b1,
    parameter int unsigned EpPeriodPs  = 2500,
    parameter int unsigned NocPeriodPs = 2000
);
  import ori_tb_cdc_axi_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::EdgeCfg;
  localparam int unsigned TimeoutNs = 2_000_000;
  localparam int unsigned MinPhasePs = 100;
  localparam int unsigned NumChan = 5;
  localparam int unsigned BurstDepth = 2 * 16;  // two whole 16-beat bursts
  localparam string Name = EpIsManager ? "cdc_axi_mi" : "cdc_axi_si";

  `ORI_TYPEDEF_AXI(tb_axi, Cfg.axi_addr_w, Cfg.axi_data_w, Cfg.axi_id_w, Cfg.axi_user_w)

  localparam int unsigned AwW = $bits(tb_axi_aw_chan_t);
  localparam int unsigned WW = $bits(tb_axi_w_chan_t);
  localparam int unsigned BW = $bits(tb_axi_b_chan_t);
  localparam int unsigned ArW = $bits(tb_axi_ar_chan_t);
  localparam int unsigned RW = $bits(tb_axi_r_chan_t);

  // Specified depth per channel: AW, W, B, AR, R.
  localparam int unsigned Depths[NumChan] = '{
      Cfg.cdc_depth,
      EpIsManager ? BurstDepth : Cfg.cdc_depth,
      Cfg.cdc_depth,
      Cfg.cdc_depth,
      EpIsManager ? Cfg.cdc_depth : BurstDepth
  };

  logic        ep_clk;
  logic        noc_clk;
  logic        ep_rst_n;
  logic        noc_rst_n;
  logic        mgr_clk;
  logic        sub_clk;

  tb_axi_req_t mgr_req;
  tb_axi_rsp_t mgr_rsp;
  tb_axi_req_t sub_req;
  tb_axi_rsp_t sub_rsp;

  initial begin : gen_ep_clk
    ep_clk = 1'b0;
    #((MinPhasePs + $urandom_range(EpPeriodPs)) * 1ps);
    forever #((EpPeriodPs / 2) * 1ps) ep_clk = ~ep_clk;
  end

  initial begin : gen_noc_clk
    noc_clk = 1'b0;
    #((MinPhasePs + $urandom_range(NocPeriodPs)) * 1ps);
    forever #((NocPeriodPs / 2) * 1ps) noc_clk = ~noc_clk;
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
      .axi_mgr_req_i(mgr_req),
      .axi_mgr_rsp_o(mgr_rsp),
      .axi_sub_req_o(sub_req),
      .axi_sub_rsp_i(sub_rsp)
  );

  initial begin : test
    ori_tb_cdc_chan_base   chans          [NumChan];
    ori_tb_cdc_chan #(AwW) aw_chan;
    ori_tb_cdc_chan #(WW)  w_chan;
    ori_tb_cdc_chan #(BW)  b_chan;
    ori_tb_cdc_chan #(ArW) ar_chan;
    ori_tb_cdc_chan #(RW)  r_chan;
    int unsigned           errors;
    int unsigned           num_reset_busy;
    bit                    finished;

    aw_chan        = new(aw_if, {Name, "_aw"});
    w_chan         = new(w_if, {Name, "_w"});
    b_chan         = new(b_if, {Name, "_b"});
    ar_chan        = new(ar_if, {Name, "_ar"});
    r_chan         = new(r_if, {Name, "_r"});
    chans[0]       = aw_chan;
    chans[1]       = w_chan;
    chans[2]       = b_chan;
    chans[3]       = ar_chan;
    chans[4]       = r_chan;
    errors         = 0;
    num_reset_busy = 0;
    finished       = 1'b0;

    fork
      begin
        // Power-up: both pins fall before the first clock edge.
        ep_rst_n  = 1'b1;
        noc_rst_n = 1'b1;
        #1ps;
        ep_rst_n  = 1'b0;
        noc_rst_n = 1'b0;
        foreach (chans[i]) chans[i].start();
        repeat (5) @(posedge ep_clk);
        #((1 + $urandom_range(EpPeriodPs)) * 1ps);
        ep_rst_n = 1'b1;
        #((1 + $urandom_range(NocPeriodPs)) * 1ps);
        noc_rst_n = 1'b1;
        resume();

        // Random traffic on all five channels, both ways.
        for (int unsigned p = 0; p < 8; p++) begin
          foreach (chans[i]) begin
            chans[i].src_on  = 1'b1;
            chans[i].src_pct = 10 + 10 * $urandom_range(9);
            chans[i].dst_pct = 10 + 10 * $urandom_range(9);
          end
          repeat (2000) @(posedge ep_clk);
        end
        drain();

        // Depth: every sink stalled, every source offering; count the beats taken.
        foreach (chans[i]) begin
          chans[i].src_on  = 1'b1;
          chans[i].src_pct = 100;
          chans[i].dst_pct = 0;
        end
        repeat (2 * BurstDepth + 40) @(posedge ep_clk);
        foreach (chans[i]) begin
          $display("RESULT %s_depth %0d entries target == %0d", chans[i].tag,
                   chans[i].outstanding(), Depths[i]);
          if (chans[i].outstanding() != Depths[i]) begin
            chans[i].fail($sformatf(
                          "%0d beats taken with the sink stalled, specified %0d",
                          chans[i].outstanding(),
                          Depths[i]
                          ));
          end
        end
        drain();

        // Endpoint reset with beats in flight while the NoC side runs (twice), then a NoC
        // reset while the endpoint side runs.
        reset_under_traffic(1'b1, num_reset_busy);
        reset_under_traffic(1'b1, num_reset_busy);
        reset_under_traffic(1'b0, num_reset_busy);
        drain();
        finished = 1'b1;
      end
      begin
        #(TimeoutNs * 1ns);
        $error("watchdog: the AXI CDC test did not finish within %0d ns", TimeoutNs);
      end
    join_any

    foreach (chans[i]) begin
      $display("INFO %s: %0d beats, %0d source stalls, %0d sink stalls", chans[i].tag,
               chans[i].num_beats, chans[i].num_src_stall, chans[i].num_dst_stall);
      if (chans[i].num_beats < 500) chans[i].fail("cover: fewer than 500 beats");
      if (chans[i].num_src_stall == 0) chans[i].fail("cover: no source stalled by a full FIFO");
      if (chans[i].num_dst_stall == 0) chans[i].fail("cover: no sink stall");
      errors += chans[i].errors;
    end
    $display("INFO %s: %0d resets with beats in flight", Name, num_reset_busy);
    if (num_reset_busy < 3) errors++;
    if (!finished) errors++;
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  // Sources and sinks on, destinations checked for spurious beats again.
  task automatic resume();
    repeat (10) @(posedge ep_clk);
    foreach (test.chans[i]) begin
      test.chans[i].src_quiet = 1'b0;
      test.chans[i].dst_quiet = 1'b0;
    end
  endtask

  // Stops new beats and waits until every beat is out; fails on a beat that stays in.
  task automatic drain();
    int unsigned waited;
    bit          busy;
    foreach (test.chans[i]) begin
      test.chans[i].src_on  = 1'b0;
      test.chans[i].dst_pct = 100;
    end
    waited = 0;
    do begin
      @(posedge ep_clk);
      waited++;
      busy = 1'b0;
      foreach (test.chans[i]) begin
        if (test.chans[i].src_pending() || test.chans[i].outstanding() != 0) busy = 1'b1;
      end
    end while (busy && waited < 4 * BurstDepth + 200);
    foreach (test.chans[i]) begin
      if (test.chans[i].src_pending() || test.chans[i].outstanding() != 0) begin
        test.chans[i].fail($sformatf("drain: %0d beats not delivered", test.chans[i].outstanding()
                           ));
      end
    end
    repeat (10) @(posedge ep_clk);
  endtask

  // One pin reset asserted between edges with traffic on every channel; the sources stop at
  // the assertion (the fence that quiesce provides), the sinks keep taking. No beat may come
  // out of either side until traffic resumes after the release.
  task automatic reset_under_traffic(bit ep_side, ref int unsigned num_reset_busy);
    bit busy;
    foreach (test.chans[i]) begin
      test.chans[i].src_on  = 1'b1;
      test.chans[i].src_pct = 100;
      test.chans[i].dst_pct = 30;
    end
    repeat (20 + $urandom_range(40)) @(posedge ep_clk);
    #((1 + $urandom_range(EpPeriodPs + NocPeriodPs)) * 1ps);
    if (ep_side) ep_rst_n = 1'b0;
    else noc_rst_n = 1'b0;
    busy = 1'b0;
    foreach (test.chans[i]) begin
      if (test.chans[i].outstanding() != 0) busy = 1'b1;
      test.chans[i].src_quiet = 1'b1;
      test.chans[i].dst_quiet = 1'b1;
      test.chans[i].flush();
    end
    if (busy) num_reset_busy++;
    #1ps;
    foreach (test.chans[i]) begin
      if (test.chans[i].dst_valid_now() !== 1'b0) begin
        test.chans[i].fail("valid not low at once after the reset assertion");
      end
    end
    repeat (4 + $urandom_range(8)) @(posedge ep_clk);
    #((1 + $urandom_range(EpPeriodPs)) * 1ps);
    if (ep_side) ep_rst_n = 1'b1;
    else noc_rst_n = 1'b1;
    // Both sides empty: nothing comes out while the sinks stay ready.
    foreach (test.chans[i]) test.chans[i].dst_pct = 100;
    repeat (20) @(posedge ep_clk);
    resume();
    foreach (test.chans[i]) test.chans[i].dst_pct = 10 + 10 * $urandom_range(9);
    repeat (600) @(posedge ep_clk);
  endtask
endmodule
