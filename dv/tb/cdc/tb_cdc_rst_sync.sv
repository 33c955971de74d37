// tb (cdc_rst_sync): ori_rst_sync from the clock-domain crossing and common-cell documents:
// rst_no falls at once when rst_ni falls (asynchronous assertion, also with the clock stopped
// and for a pulse shorter than a clock period); after rst_ni rises, rst_no rises at the
// second rising clock edge and at no other time (synchronous release); with the clock stopped
// it stays low; with scan_mode_i high rst_no follows rst_ni in both directions, with or
// without a clock. Every change of rst_ni falls at a random time between clock edges.
module tb;
  localparam int unsigned PeriodPs = 2000;
  localparam int unsigned NumCycles = 200;
  localparam int unsigned ReleaseEdges = 2;
  localparam int unsigned TimeoutNs = 1_000_000;
  localparam realtime Skew = 50ps;

  logic        clk;
  logic        clk_en;
  logic        rst_n;
  logic        scan_mode;
  logic        rst_sync_n;
  int unsigned errors;
  int unsigned edges_min;
  int unsigned edges_max;
  realtime     last_edge;

  initial begin : gen_clk
    clk = 1'b0;
    #(777ps);
    forever begin
      #((PeriodPs / 2) * 1ps);
      if (clk_en) clk = ~clk;
      else clk = 1'b0;
    end
  end

  always @(posedge clk) last_edge = $realtime;

  ori_rst_sync i_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .scan_mode_i(scan_mode),
      .rst_no     (rst_sync_n)
  );

  function automatic void fail(string msg);
    errors++;
    $error("cdc_rst_sync at %0t: %s", $time, msg);
  endfunction

  // Outside scan mode rst_no rises only in the time step of a rising clock edge.
  always @(posedge rst_sync_n) begin
    if (scan_mode === 1'b0 && $realtime != last_edge) begin
      fail("rst_no rose outside a rising clock edge");
    end
  end

  // A random point between two clock edges, Skew clear of either.
  task automatic between_edges();
    @(posedge clk);
    #(Skew + $urandom_range(PeriodPs - 4 * 50) * 1ps);
  endtask

  task automatic assert_reset(string where);
    rst_n = 1'b0;
    #1ps;
    if (rst_sync_n !== 1'b0)
      fail($sformatf("rst_no not low at once after rst_ni fell (%s)", where));
  endtask

  // Release between edges; rst_no must stay low through the first edge and rise at the
  // second.
  task automatic release_reset();
    int unsigned edges;
    between_edges();
    rst_n = 1'b1;
    edges = 0;
    #1ps;
    while (rst_sync_n !== 1'b1 && edges < 10) begin
      @(posedge clk);
      edges++;
      #(Skew);
    end
    if (edges < edges_min) edges_min = edges;
    if (edges > edges_max) edges_max = edges;
    if (edges != ReleaseEdges) begin
      fail($sformatf("rst_no rose at edge %0d after the release, specified %0d", edges, ReleaseEdges
           ));
    end
  endtask

  initial begin : test
    bit finished;
    errors    = 0;
    edges_min = '1;
    edges_max = 0;
    last_edge = 0;
    finished  = 1'b0;
    clk_en    = 1'b1;
    scan_mode = 1'b0;
    rst_n     = 1'b1;
    fork
      begin
        #1ps;
        assert_reset("power-up");
        repeat (3) @(posedge clk);
        release_reset();
        // Assertion and release at random points, clock running.
        for (int unsigned i = 0; i < NumCycles; i++) begin
          repeat ($urandom_range(4)) @(posedge clk);
          between_edges();
          assert_reset("clock running");
          repeat ($urandom_range(
              3
          )) begin
            @(posedge clk);
            #(Skew);
            if (rst_sync_n !== 1'b0) fail("rst_no high while rst_ni is low");
          end
          release_reset();
        end
        // A pulse shorter than a clock period, between edges.
        for (int unsigned i = 0; i < 20; i++) begin
          between_edges();
          assert_reset("short pulse");
          #((1 + $urandom_range(PeriodPs / 4)) * 1ps);
          rst_n = 1'b1;
          begin
            int unsigned edges;
            edges = 0;
            #1ps;
            while (rst_sync_n !== 1'b1 && edges < 10) begin
              @(posedge clk);
              edges++;
              #(Skew);
            end
            if (edges != ReleaseEdges) begin
              fail($sformatf(
                   "short pulse: rst_no rose at edge %0d, specified %0d", edges, ReleaseEdges));
            end
          end
        end
        // Clock stopped: assertion still immediate, no release without edges.
        between_edges();
        clk_en = 1'b0;
        #(3 * PeriodPs * 1ps);
        assert_reset("clock stopped");
        #(2 * PeriodPs * 1ps);
        rst_n = 1'b1;
        #(10 * PeriodPs * 1ps);
        if (rst_sync_n !== 1'b0) fail("rst_no rose with the clock stopped");
        clk_en = 1'b1;
        begin
          int unsigned edges;
          edges = 0;
          while (rst_sync_n !== 1'b1 && edges < 10) begin
            @(posedge clk);
            edges++;
            #(Skew);
          end
          if (edges != ReleaseEdges) begin
            fail($sformatf(
                 "clock restarted: rst_no rose at edge %0d, specified %0d", edges, ReleaseEdges));
          end
        end
        // Scan mode, entered while in reset: rst_no follows rst_ni, clock running or stopped.
        between_edges();
        assert_reset("before scan mode");
        scan_mode = 1'b1;
        for (int unsigned i = 0; i < 40; i++) begin
          clk_en = (i < 20);
          #((1 + $urandom_range(3 * PeriodPs)) * 1ps);
          rst_n = ~rst_n;
          #1ps;
          if (rst_sync_n !== rst_n) begin
            fail($sformatf("scan mode: rst_no %b, rst_ni %b", rst_sync_n, rst_n));
          end
        end
        // Leave scan mode in reset, then a functional release.
        clk_en = 1'b1;
        between_edges();
        assert_reset("leaving scan mode");
        scan_mode = 1'b0;
        repeat (3) @(posedge clk);
        release_reset();
        finished = 1'b1;
      end
      begin
        #(TimeoutNs * 1ns);
        $error("watchdog: the reset synchronizer test did not finish within %0d ns", TimeoutNs);
      end
    join_any
    $display("RESULT cdc_rst_sync_release_edges_min %0d edges target >= %0d", edges_min,
             ReleaseEdges);
    $display("RESULT cdc_rst_sync_release_edges_max %0d edges target <= %0d", edges_max,
             ReleaseEdges);
    ori_tb_util_pkg::ori_tb_finish(errors + (finished ? 0 : 1));
  end
endmodule
