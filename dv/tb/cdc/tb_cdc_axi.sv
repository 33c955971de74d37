// tb (cdc_axi_*): ori_axi_cdc of the edge-compute configuration, endpoint clock EpPeriodPs and
// NoC clock NocPeriodPs with random start phases, EpIsManager 1 (MI) or 0 (SI). Each of the
// five channels has a random source and sink (ori_tb_cdc_chan): random traffic on all five
// at once, in order and without loss; the depth of each channel, counted by filling it with
// its sink stalled (every channel Cfg.cdc_depth: the burst-deep buffers are the NI's own);
// a reset of the endpoint side (and once of the NoC side) with beats in flight while the
// other side keeps running: no beat comes out afterwards, and traffic resumes.
module tb #(
    parameter bit          EpIsManager = 1'b1,
    parameter int unsigned EpPeriodPs  = 2500,
    parameter int unsigned NocPeriodPs = 2000
);
  import ori_tb_cdc_axi_pkg::*;

  localparam int unsigned TimeoutNs = 2_000_000;
  localparam int unsigned NumChan = 5;
  localparam int unsigned WaitBeats = 2 * 16;  // bound of the settle waits: two 16-beat bursts
  localparam string Name = EpIsManager ? "cdc_axi_mi" : "cdc_axi_si";

  // Specified depth per channel: AW, W, B, AR, R.
  localparam int unsigned Depths[NumChan] = '{
      Cfg.cdc_depth,
      Cfg.cdc_depth,
      Cfg.cdc_depth,
      Cfg.cdc_depth,
      Cfg.cdc_depth
  };

  // Lead of one channel over another that the bench's manager allows: W bursts ahead of their
  // AWs, AWs ahead of their W bursts (the MI's buffering bounds both in the system).
  localparam int unsigned WLeadBursts = 2;
  localparam int unsigned AwLeadBursts = 24;
  // Beats the manager may still owe when a drain begins: the W bursts of AWs that lead by up to
  // AwLeadBursts (the AWs owed for leading W bursts are fewer). The drain waits for them too.
  localparam int unsigned OwedBeats = AwLeadBursts * ori_pkg::MaxBurstBeats;

  logic ep_clk;
  logic noc_clk;
  logic ep_rst_n;
  logic noc_rst_n;
  logic mgr_clk;
  logic unused_qack;
  logic unused_qreq;

  ori_tb_cdc_axi_harness #(
      .EpIsManager(EpIsManager)
  ) h (
      .ep_period_ps (EpPeriodPs),
      .noc_period_ps(NocPeriodPs),
      .ep_clk       (ep_clk),
      .noc_clk      (noc_clk),
      .mgr_clk      (mgr_clk),
      .sub_clk      (),
      .ep_rst_n     (ep_rst_n),
      .noc_rst_n    (noc_rst_n),
      .ep_qreq      (1'b0),
      .ep_qack      (unused_qack),
      .noc_qreq_in  (1'b0),
      .noc_qreq_out (unused_qreq),
      .noc_qack     (1'b0)
  );

  // The bench's AXI4 manager: an AW may lead its W burst by AwLeadBursts, and the AW of every
  // W burst started ahead of it is owed (sent also with the AW source off).
  always @(posedge mgr_clk) begin : manager_leads
    if (test.w_chan != null) begin
      test.aw_chan.offer_limit = test.aw_chan.num_src_hs +
          ((test.w_chan.aw_lead() < AwLeadBursts) ? 1 : 0);
      test.aw_chan.owed_limit = test.aw_chan.num_src_hs + test.w_chan.w_lead();
    end
  end

  initial begin : test
    ori_tb_cdc_chan_base         chans          [NumChan];
    ori_tb_cdc_chan #(AwW)       aw_chan;
    ori_tb_cdc_wburst_chan #(WW) w_chan;
    ori_tb_cdc_chan #(BW)        b_chan;
    ori_tb_cdc_chan #(ArW)       ar_chan;
    ori_tb_cdc_chan #(RW)        r_chan;
    int unsigned                 errors;
    int unsigned                 num_reset_busy;
    bit                          finished;

    aw_chan        = new(h.aw_if, {Name, "_aw"});
    w_chan         = new(h.w_if, {Name, "_w"}, aw_chan, WLastMask, WLeadBursts);
    b_chan         = new(h.b_if, {Name, "_b"});
    ar_chan        = new(h.ar_if, {Name, "_ar"});
    r_chan         = new(h.r_if, {Name, "_r"});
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
        repeat (2 * WaitBeats + 40) @(posedge ep_clk);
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

  // Stops new beats, lets the sources send what the manager owes (W bursts of accepted AWs, AWs
  // of W bursts started) at full rate and waits until every beat is out; fails on a beat that
  // stays in or is still owed.
  task automatic drain();
    int unsigned waited;
    bit          busy;
    foreach (test.chans[i]) begin
      test.chans[i].src_on  = 1'b0;
      test.chans[i].src_pct = 100;
      test.chans[i].dst_pct = 100;
    end
    waited = 0;
    do begin
      @(posedge ep_clk);
      waited++;
      busy = 1'b0;
      foreach (test.chans[i]) begin
        if (test.chans[i].src_pending() || test.chans[i].src_owes() ||
            test.chans[i].outstanding() != 0) begin
          busy = 1'b1;
        end
      end
    end while (busy && waited < 4 * WaitBeats + 200 + OwedBeats);
    foreach (test.chans[i]) begin
      if (test.chans[i].src_pending() || test.chans[i].src_owes() ||
          test.chans[i].outstanding() != 0) begin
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
