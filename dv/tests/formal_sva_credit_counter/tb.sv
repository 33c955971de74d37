// Bench of ori_credit_counter_sva_chk in the harness ori_credit_counter_fv: the
// concurrent-assertion form of the ori_credit_counter formal properties. A random sender consumes
// only with avail_o (also on the zero-bubble return) and a random receiver returns credits only
// while some are outstanding, with resets under traffic. The bench fails unless the count reached
// both 0 and Depth and a consume was taken on a same-cycle return at count 0.
module tb #(
    parameter int unsigned Depth  = 6,
    parameter int unsigned Cycles = 20000
);
  import ori_tb_util_pkg::*;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam realtime ClkPeriod = 2ns;

  logic                     clk;
  logic                     rst_n;
  logic                     consume;
  logic                     ret;
  logic                     avail;
  logic                     full;
  logic        [CountW-1:0] count;
  int unsigned              errors;
  int unsigned              seen_empty;
  int unsigned              seen_full;
  int unsigned              seen_zero_bubble;

  ori_credit_counter_fv #(
      .Depth(Depth)
  ) u_fv (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .consume_i(consume),
      .return_i (ret),
      .avail_o  (avail),
      .full_o   (full),
      .count_o  (count)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial ori_tb_watchdog(ClkPeriod * (Cycles + 1000));

  initial begin
    int unsigned phase;
    errors           = 0;
    seen_empty       = 0;
    seen_full        = 0;
    seen_zero_bubble = 0;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    rst_n            = 1'b1;
    rst_n <= #100ps 1'b0;
    consume = 1'b0;
    ret     = 1'b0;
    repeat (3) @(posedge clk);
    #(ClkPeriod / 4) rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      if (rst_n && count == '0) seen_empty++;
      if (rst_n && full) seen_full++;
      if (rst_n && count == '0 && ret && consume) seen_zero_bubble++;
      #(ClkPeriod / 4);
      rst_n = ($urandom_range(1999) != 0);
      // Phases of 64 cycles bias the traffic toward draining or toward refilling.
      phase = (c / 64) % 3;
      ret   = !full && ($urandom_range(3) < (phase == 0 ? 3 : 1));
      #(ClkPeriod / 8);  // avail_o follows return_i combinationally
      consume = avail && ($urandom_range(3) < (phase == 1 ? 1 : 3));
    end
    $display("cycles at count 0: %0d, at Depth: %0d, zero-bubble consumes: %0d", seen_empty,
             seen_full, seen_zero_bubble);
    if (seen_empty == 0 || seen_full == 0 || seen_zero_bubble == 0) begin
      $error("the stimulus did not reach count 0, Depth and a zero-bubble consume");
      errors++;
    end
    ori_tb_finish(errors);
  end

endmodule
