// ori_tb_cdc_fifo_checker: stimulus, scoreboard and checks for one ori_cdc_fifo instance on
// two free-running clocks, from the clock-domain crossing document (ori_cdc_fifo):
//   a word is written on wr_valid_i && wr_ready_o at a write-clock edge and read on
//   rd_valid_o && rd_ready_i at a read-clock edge; words come out once each, in order;
//   rd_valid_o means not empty: never high with no word outstanding, and, once high, it stays
//   high with rd_data_o unchanged until the read; wr_ready_o means not full: it falls only
//   with a write, and never more than Depth words are outstanding; with the reader stalled
//   the writer places exactly Depth words;
//   throughput: one word per cycle of the slower clock when neither side stalls;
//   latency from a write to rd_valid_o: 3 to 4 read-clock cycles, counted as read-clock
//   edges after the write's edge up to the edge after which rd_valid_o is high;
//   reset: both sides asserted together and asynchronously, each released at its own clock
//   (as ori_axi_cdc does it); both sides empty afterwards.
// Each side is driven and sampled Skew after its own rising edge; a handshake is decided at
// the next rising edge from the values driven and sampled then.
class ori_tb_cdc_fifo_checker #(
    int unsigned Depth = 8,
    int unsigned DataW = 32
) extends ori_tb_cell_pkg::ori_tb_cell_checker;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned SeqW = 16;
  localparam int unsigned LatTarget_min = 3;
  localparam int unsigned LatTarget_max = 4;
  localparam realtime Skew = 50ps;

  typedef logic [DataW-1:0] data_t;

  virtual ori_tb_cdc_fifo_if #(DataW) vif;
  string                              tag;
  int unsigned                        wr_period_ps;
  int unsigned                        rd_period_ps;
  bit                                 wr_slow;  // the write clock is the slower one (or equal)
  bit                                 trace;  // +cdc_trace: print every clock edge of each side

  // Scoreboard: words written and not yet read, oldest first.
  data_t                              sb                                                        [$];

  // Stimulus control, set by the phases.
  bit                                 wr_on;  // the writer offers new words
  int unsigned                        wr_pct;  // percent of cycles the writer offers a word
  int unsigned                        rd_pct;  // percent of cycles the reader is ready
  bit                                 wr_single;  // latency probe: one word at a time
  bit                                 wr_in_reset;
  bit                                 rd_in_reset;

  // Writer state
  bit                                 wr_valid_q;
  data_t                              wr_data_q;
  bit                                 wr_ready_seen;
  int unsigned                        seq;
  // Reader state
  bit                                 rd_valid_seen;
  data_t                              rd_data_seen;
  bit                                 rd_ready_q;
  longint unsigned                    rd_edges;
  longint unsigned                    wr_edges;

  // Throughput window, counted on the slower side.
  bit                                 meas_on;
  longint unsigned                    meas_edges;
  longint unsigned                    meas_words;
  // Latency probe
  bit                                 lat_pending;
  longint unsigned                    lat_start;
  int unsigned                        lat_min;
  int unsigned                        lat_max;
  int unsigned                        lat_num;
  longint unsigned                    lat_sum;

  // Cover counters
  longint unsigned                    num_wr;
  longint unsigned                    num_rd;
  longint unsigned                    num_wr_stall;  // word offered, wr_ready_o low
  longint unsigned                    num_rd_stall;  // rd_valid_o high, reader not ready
  int unsigned                        num_reset_busy;  // resets with words in flight
  int unsigned                        num_fill;  // fills to exactly Depth words

  function new(virtual ori_tb_cdc_fifo_if #(DataW) bench_if, string name, int unsigned wr_ps,
               int unsigned rd_ps);
    vif            = bench_if;
    tag            = name;
    wr_period_ps   = wr_ps;
    rd_period_ps   = rd_ps;
    wr_slow        = wr_ps >= rd_ps;
    errors         = 0;
    trace          = $test$plusargs("cdc_trace");
    wr_on          = 1'b0;
    wr_pct         = 0;
    rd_pct         = 0;
    wr_single      = 1'b0;
    wr_in_reset    = 1'b1;
    rd_in_reset    = 1'b1;
    wr_valid_q     = 1'b0;
    wr_data_q      = '0;
    wr_ready_seen  = 1'b0;
    seq            = 0;
    rd_valid_seen  = 1'b0;
    rd_data_seen   = '0;
    rd_ready_q     = 1'b0;
    rd_edges       = 0;
    wr_edges       = 0;
    meas_on        = 1'b0;
    meas_edges     = 0;
    meas_words     = 0;
    lat_pending    = 1'b0;
    lat_start      = 0;
    lat_min        = '1;
    lat_max        = 0;
    lat_num        = 0;
    lat_sum        = 0;
    num_wr         = 0;
    num_rd         = 0;
    num_wr_stall   = 0;
    num_rd_stall   = 0;
    num_reset_busy = 0;
    num_fill       = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) begin
      $error("%s at %0t (write cycle %0d, read cycle %0d): %s", tag, $time, wr_edges, rd_edges,
             msg);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Write side: one iteration per write-clock edge.
  // ------------------------------------------------------------------------------------------
  task automatic writer();
    bit hs;
    forever begin
      @(posedge vif.wr_clk);
      wr_edges++;
      hs = !wr_in_reset && wr_valid_q && wr_ready_seen;
      if (meas_on && wr_slow) begin
        meas_edges++;
        if (hs) meas_words++;
      end
      if (trace) begin
        $display("TRACE %s %0t wr edge: valid %b ready_seen %b hs %b data %h sb %0d", tag, $time,
                 wr_valid_q, wr_ready_seen, hs, wr_data_q, sb.size());
      end
      if (hs) begin
        sb.push_back(wr_data_q);
        num_wr++;
        if (sb.size() > Depth) begin
          fail($sformatf("write taken with %0d words outstanding, Depth %0d", sb.size() - 1, Depth
               ));
        end
        if (wr_single) begin
          lat_pending = 1'b1;
          lat_start   = rd_edges;
        end
      end else if (!wr_in_reset && wr_valid_q) begin
        num_wr_stall++;
      end
      #(Skew);
      if (!wr_in_reset) begin
        if ($isunknown(vif.wr_ready)) begin
          fail("wr_ready_o unknown out of reset");
        end else if (wr_ready_seen && !hs && !vif.wr_ready) begin
          fail("wr_ready_o fell without a write");
        end
      end
      wr_ready_seen = !wr_in_reset && (vif.wr_ready === 1'b1);
      // A word offered is held until it is taken.
      if (wr_in_reset) begin
        wr_valid_q = 1'b0;
      end else if (!wr_valid_q || hs) begin
        wr_valid_q = 1'b0;
        if (wr_on && $urandom_range(99) < wr_pct) begin
          wr_valid_q = 1'b1;
          wr_data_q  = data_t'({SeqW'(seq), 16'($urandom)});
          seq++;
          if (wr_single) wr_on = 1'b0;
        end
      end
      vif.wr_valid = wr_valid_q;
      vif.wr_data  = wr_valid_q ? wr_data_q : data_t'($urandom);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Read side: one iteration per read-clock edge.
  // ------------------------------------------------------------------------------------------
  task automatic reader();
    bit          hs;
    data_t       expected;
    int unsigned lat;
    forever begin
      @(posedge vif.rd_clk);
      rd_edges++;
      hs = !rd_in_reset && rd_valid_seen && rd_ready_q;
      if (meas_on && !wr_slow) begin
        meas_edges++;
        if (hs) meas_words++;
      end
      if (trace) begin
        $display("TRACE %s %0t rd edge: valid_seen %b ready %b hs %b data %h sb %0d", tag, $time,
                 rd_valid_seen, rd_ready_q, hs, rd_data_seen, sb.size());
      end
      if (hs) begin
        num_rd++;
        if (sb.size() == 0) begin
          fail($sformatf("read %h with no word outstanding (spurious or duplicated)", rd_data_seen
               ));
        end else begin
          expected = sb.pop_front();
          if (rd_data_seen !== expected) begin
            fail($sformatf(
                 "read %h, expected %h (lost, reordered or corrupted)", rd_data_seen, expected));
          end
        end
        if (lat_pending) begin
          // rd_valid_o was first sampled high after the previous read edge.
          lat         = int'(rd_edges - lat_start) - 1;
          lat_pending = 1'b0;
          lat_num++;
          lat_sum += 64'(lat);
          if (lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
        end
      end else if (!rd_in_reset && rd_valid_seen) begin
        num_rd_stall++;
      end
      #(Skew);
      if (rd_in_reset) begin
        if (vif.rd_valid !== 1'b0) fail("rd_valid_o not low in reset");
      end else begin
        if ($isunknown(vif.rd_valid)) begin
          fail("rd_valid_o unknown out of reset");
        end else if (vif.rd_valid && sb.size() == 0) begin
          fail($sformatf("rd_valid_o high with no word outstanding, rd_data_o %h", vif.rd_data));
        end else if (vif.rd_valid && $isunknown(vif.rd_data)) begin
          fail("rd_data_o unknown while rd_valid_o is high");
        end
        if (rd_valid_seen && !hs) begin
          if (vif.rd_valid !== 1'b1) begin
            fail("rd_valid_o fell without a read");
          end else if (vif.rd_data !== rd_data_seen) begin
            fail($sformatf(
                 "rd_data_o changed from %h to %h while stalled", rd_data_seen, vif.rd_data));
          end
        end
      end
      rd_valid_seen = !rd_in_reset && (vif.rd_valid === 1'b1);
      rd_data_seen  = vif.rd_data;
      rd_ready_q    = !rd_in_reset && ($urandom_range(99) < rd_pct);
      vif.rd_ready  = rd_ready_q;
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------------------------
  task automatic wait_slow(int unsigned cycles);
    repeat (cycles) begin
      if (wr_slow) @(posedge vif.wr_clk);
      else @(posedge vif.rd_clk);
    end
  endtask

  // Stops new words, reads everything; fails if words stay undelivered.
  task automatic drain();
    int unsigned waited;
    wr_on  = 1'b0;
    rd_pct = 100;
    waited = 0;
    while ((wr_valid_q || sb.size() != 0) && waited < 4 * Depth + 200) begin
      wait_slow(1);
      waited++;
    end
    if (wr_valid_q || sb.size() != 0) begin
      fail($sformatf("drain: %0d words not delivered, write pending %b", sb.size(), wr_valid_q));
    end
    // Empty: rd_valid_o must stay low (checked every read cycle).
    wait_slow(10);
  endtask

  // Both sides asserted together between edges, new words stopped; each side released on its
  // own clock, two edges after the pin release and half the skew after the edge (a
  // synchronizer's clock-to-output).
  task automatic reset_both(int unsigned hold_slow_cycles);
    #((1 + $urandom_range(wr_period_ps + rd_period_ps)) * 1ps);
    vif.wr_rst_n = 1'b0;
    vif.rd_rst_n = 1'b0;
    wr_in_reset  = 1'b1;
    rd_in_reset  = 1'b1;
    wr_on        = 1'b0;
    if (sb.size() != 0) num_reset_busy++;
    sb.delete();
    lat_pending = 1'b0;
    #1ps;
    if (vif.rd_valid !== 1'b0) fail("rd_valid_o not low at once after the reset assertion");
    wait_slow(hold_slow_cycles);
    #((1 + $urandom_range(wr_period_ps + rd_period_ps)) * 1ps);
    fork
      begin
        repeat (2) @(posedge vif.wr_clk);
        #(Skew / 2);
        vif.wr_rst_n = 1'b1;
        wr_in_reset  = 1'b0;
      end
      begin
        repeat (2) @(posedge vif.rd_clk);
        #(Skew / 2);
        vif.rd_rst_n = 1'b1;
        rd_in_reset  = 1'b0;
      end
    join
    // Empty after reset: not full within the pointer synchronization, nothing to read.
    wait_slow(8);
    if (vif.wr_ready !== 1'b1) fail("wr_ready_o not high after reset with the FIFO empty");
  endtask

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------
  // Neither side stalls: the slower side moves a word every cycle.
  task automatic phase_stream(int unsigned window, string figure);
    real rate;
    wr_pct = 100;
    rd_pct = 100;
    wr_on  = 1'b1;
    wait_slow(200);
    meas_on = 1'b1;
    wait_slow(window);
    meas_on = 1'b0;
    drain();
    rate = real'(meas_words) / real'(meas_edges);
    $display("INFO %s: %0d words in %0d %s-clock cycles without stalls", tag, meas_words,
             meas_edges, wr_slow ? "write" : "read");
    $display("RESULT %s_%s %.4f words/slow_cycle target >= 1.0", tag, figure, rate);
    if (meas_edges == 0 || meas_words != meas_edges) begin
      fail($sformatf(
           "throughput %0d words in %0d slower-clock cycles, expected one per cycle",
           meas_words,
           meas_edges
           ));
    end
  endtask

  // One word at a time into the empty FIFO, the reader always ready, the read clock moved by a
  // random phase before each word.
  task automatic phase_latency(int unsigned num);
    int unsigned waited;
    rd_pct    = 100;
    wr_pct    = 100;
    wr_single = 1'b1;
    for (int unsigned i = 0; i < num; i++) begin
      vif.clk_stretch_ps = 1 + $urandom_range(rd_period_ps - 1);
      wait_slow(2);
      wr_on  = 1'b1;
      waited = 0;
      while ((wr_on || wr_valid_q || lat_pending) && waited < 100) begin
        wait_slow(1);
        waited++;
      end
      if (lat_pending || wr_valid_q) fail("latency probe: the word did not come out");
      wait_slow(1 + $urandom_range(3));
    end
    wr_single = 1'b0;
    wr_on     = 1'b0;
    drain();
    $display("INFO %s: write to rd_valid_o over %0d words: min %0d, mean %.2f, max %0d", tag,
             lat_num, lat_min, real'(lat_sum) / real'(lat_num), lat_max);
    $display("RESULT %s_latency_min %0d rd_cycles target >= %0d", tag, lat_min, LatTarget_min);
    $display("RESULT %s_latency_max %0d rd_cycles target <= %0d", tag, lat_max, LatTarget_max);
    if (lat_num != num) fail($sformatf("latency: %0d of %0d words measured", lat_num, num));
    if (lat_min < LatTarget_min || lat_max > LatTarget_max) begin
      fail($sformatf(
           "latency %0d to %0d read cycles, specified %0d to %0d",
           lat_min,
           lat_max,
           LatTarget_min,
           LatTarget_max
           ));
    end
  endtask

  // The reader stalls; the writer places exactly Depth words, then wr_ready_o stays low.
  task automatic phase_fill();
    rd_pct = 0;
    wr_pct = 100;
    wr_on  = 1'b1;
    // Depth writes plus the read pointer's way back, with margin, on the write clock.
    repeat (Depth + 40) @(posedge vif.wr_clk);
    repeat (10) @(posedge vif.rd_clk);
    if (sb.size() != Depth) begin
      fail($sformatf("fill with the reader stalled: %0d words taken, Depth %0d", sb.size(), Depth));
    end else begin
      num_fill++;
    end
    if (!wr_valid_q || wr_ready_seen) fail("fill: wr_ready_o not low with Depth words stored");
    $display("INFO %s: %0d words taken with the reader stalled", tag, sb.size());
    drain();
  endtask

  task automatic phase_random(int unsigned length);
    wr_pct = 10 + 10 * $urandom_range(9);
    rd_pct = 10 + 10 * $urandom_range(9);
    wr_on  = 1'b1;
    wait_slow(length);
  endtask

  // Reset of both sides with words in flight, then a clean restart.
  task automatic phase_reset();
    wr_pct = 100;
    rd_pct = 30;
    wr_on  = 1'b1;
    wait_slow(Depth + 10 + $urandom_range(20));
    reset_both(3 + $urandom_range(6));
    wr_on = 1'b1;
    wait_slow(300);
  endtask

  task automatic run();
    int unsigned total;
    fork
      writer();
      reader();
    join_none
    vif.wr_valid       = 1'b0;
    vif.rd_ready       = 1'b0;
    vif.wr_data        = '0;
    vif.clk_stretch_ps = 0;
    // Power-up reset: a falling edge before the first clock edge, released like every later
    // reset.
    vif.wr_rst_n       = 1'b1;
    vif.rd_rst_n       = 1'b1;
    #1ps;
    vif.wr_rst_n = 1'b0;
    vif.rd_rst_n = 1'b0;
    reset_both(4);
    phase_stream(4000, "throughput");
    phase_latency(200);
    phase_fill();
    for (int unsigned i = 0; i < 8; i++) phase_random(600);
    phase_reset();
    phase_fill();
    for (int unsigned i = 0; i < 4; i++) phase_random(600);
    phase_reset();
    phase_reset();
    phase_stream(1000, "throughput_after_reset");
    for (int unsigned i = 0; i < 4; i++) phase_random(600);
    drain();
    total = int'(num_wr);
    $display("INFO %s: %0d words written, %0d read, %0d write stalls, %0d read stalls", tag, total,
             num_rd, num_wr_stall, num_rd_stall);
    $display("INFO %s: %0d resets with words in flight, %0d fills to Depth", tag, num_reset_busy,
             num_fill);
    if (num_wr_stall == 0) fail("cover: no write stalled by a full FIFO");
    if (num_rd_stall == 0) fail("cover: no read stall");
    if (num_reset_busy < 3) fail("cover: fewer than three resets with words in flight");
    if (num_fill < 2) fail("cover: fewer than two fills to Depth");
  endtask
endclass
