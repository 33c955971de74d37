// tb (si_ctrl_events): ori_ni_si_ctrl alone (AXI subordinate interface specification,
// "Control", "Events", "Fence and quiesce"). Pending counts: discard (one input per source)
// and fenced_rsp (B and R answers) pulse one per cycle from a count that saturates at 15; a
// model of that rule written from the specification (pulse when the count or a source is
// nonzero; count = min(count + sources - pulse, 15)) gives the expected registered pulse of
// every cycle. Stimulus: bursts of 1, 8, 15, 16 and 40 cycles with both answers (n + 15 pulses
// for n > 15, 2 * n otherwise), bursts of every discard source, then random sources. Fence: an
// expiry sets fenced_o in t+1 and pulses sub_timeout in t+2 once, an expiry while fenced is
// ignored, fence_clear_i clears it. Quiesce: blocked_o in t+1, no acknowledge while a
// transaction is held, the acknowledge once nothing is held, falling with the request.
module tb;

  localparam int unsigned PendMax = 15;
  localparam int unsigned TimeoutCycles = 100000;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    quiesce_req;
  logic                    quiesce_ack;
  logic                    fence_clear;
  logic                    expire;
  logic                    held;
  logic                    queues_empty;
  logic              [1:0] answer;
  logic              [3:0] discard;
  logic                    poison_rsp;
  logic                    blocked;
  logic                    fenced;
  ori_pkg::ni_stat_t       stat;
  ori_pkg::ni_evt_t        evt;
  logic                    idle;

  int unsigned             errors = 0;
  int unsigned             cycle = 0;
  // Model state and the expected registered outputs of the cycle after the edge
  int unsigned             m_disc;
  int unsigned             m_ans;
  bit                      exp_disc;
  bit                      exp_ans;
  bit                      exp_poison;
  int unsigned             n_ans_pulses;
  int unsigned             n_disc_pulses;
  int unsigned             n_sub_timeout;
  bit                      check_on;

  always #1ns clk = ~clk;

  ori_ni_si_ctrl u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .quiesce_req_i (quiesce_req),
      .quiesce_ack_o (quiesce_ack),
      .fence_clear_i (fence_clear),
      .expire_i      (expire),
      .held_i        (held),
      .queues_empty_i(queues_empty),
      .answer_i      (answer),
      .discard_i     (discard),
      .poison_rsp_i  (poison_rsp),
      .blocked_o     (blocked),
      .fenced_o      (fenced),
      .stat_o        (stat),
      .evt_o         (evt),
      .idle_o        (idle)
  );

  function automatic int unsigned ones(input logic [3:0] v);
    return int'(v[0]) + int'(v[1]) + int'(v[2]) + int'(v[3]);
  endfunction

  // The specification's pending-count rule for one kind: returns the pulse.
  function automatic bit pend_step(ref int unsigned count, input int unsigned sources);
    bit          pulse;
    int unsigned sum;
    pulse = (count + sources) != 0;
    sum   = count + sources - int'(pulse);
    count = (sum > PendMax) ? PendMax : sum;
    return pulse;
  endfunction

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Model at the edge (inputs of the ending cycle), compare after it.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      m_disc     = 0;
      m_ans      = 0;
      exp_disc   = 1'b0;
      exp_ans    = 1'b0;
      exp_poison = 1'b0;
    end else begin
      exp_disc   = pend_step(m_disc, ones(discard));
      exp_ans    = pend_step(m_ans, ones({2'b00, answer}));
      exp_poison = poison_rsp;
    end
  end

  always @(negedge clk) begin
    if (rst_n && check_on) begin
      if (evt.discard !== exp_disc)
        fail($sformatf("discard %b, expected %b", evt.discard, exp_disc));
      if (stat.fenced_rsp !== exp_ans) begin
        fail($sformatf("fenced_rsp %b, expected %b", stat.fenced_rsp, exp_ans));
      end
      if (evt.poison_rsp !== exp_poison) begin
        fail($sformatf("poison_rsp %b, expected %b", evt.poison_rsp, exp_poison));
      end
      n_ans_pulses += int'(stat.fenced_rsp);
      n_disc_pulses += int'(evt.discard);
      n_sub_timeout += int'(evt.sub_timeout);
    end
  end

  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic answer_burst(int unsigned n);
    int unsigned p0;
    int unsigned exp;
    p0 = n_ans_pulses;
    answer <= 2'b11;
    step(n);
    answer <= 2'b00;
    step(PendMax + 5);
    exp = (n > PendMax) ? n + PendMax : 2 * n;
    $display("answer burst of %0d cycles: %0d fenced_rsp pulses, expected %0d", n,
             n_ans_pulses - p0, exp);
    if (n_ans_pulses - p0 != exp) fail($sformatf("answer burst of %0d: pulse count", n));
  endtask

  task automatic discard_burst(int unsigned n, logic [3:0] src);
    int unsigned p0;
    int unsigned k;
    int unsigned exp;
    p0 = n_disc_pulses;
    k  = ones(src);
    discard <= src;
    step(n);
    discard <= '0;
    step(PendMax + 5);
    // k sources for n cycles: the count grows by k - 1 a cycle up to 15.
    exp = (k * n <= n + PendMax) ? k * n : n + PendMax;
    $display("discard burst of %0d cycles, %0d sources: %0d pulses, expected %0d", n, k,
             n_disc_pulses - p0, exp);
    if (n_disc_pulses - p0 != exp) fail($sformatf("discard burst of %0d: pulse count", n));
  endtask

  initial begin
    rst_n = 1'b1;
    rst_n <= #100ps 1'b0;
    quiesce_req   = 1'b0;
    fence_clear   = 1'b0;
    expire        = 1'b0;
    held          = 1'b0;
    queues_empty  = 1'b1;
    answer        = '0;
    discard       = '0;
    poison_rsp    = 1'b0;
    check_on      = 1'b0;
    n_ans_pulses  = 0;
    n_disc_pulses = 0;
    n_sub_timeout = 0;
    step(4);
    rst_n <= 1'b1;
    step(2);
    check_on = 1'b1;
    // Pending counts
    answer <= 2'b01;
    step(5);
    answer <= 2'b00;
    step(2);
    foreach (tb.BurstLens[i]) answer_burst(tb.BurstLens[i]);
    foreach (tb.BurstLens[i]) discard_burst(tb.BurstLens[i], 4'b0011);
    discard_burst(6, 4'b0111);
    discard_burst(12, 4'b0111);
    discard_burst(20, 4'b1111);
    repeat (2000) begin
      answer     <= 2'($urandom());
      discard    <= 4'($urandom());
      poison_rsp <= 1'($urandom());
      step(1);
    end
    answer     <= '0;
    discard    <= '0;
    poison_rsp <= 1'b0;
    step(PendMax + 5);
    if (!idle) fail("not idle after the event bursts");
    // Fence
    n_sub_timeout = 0;
    expire <= 1'b1;
    step(1);
    expire <= 1'b0;
    if (!fenced || !blocked)
      fail($sformatf("fenced_o %b blocked_o %b after an expiry", fenced, blocked));
    step(1);
    if (n_sub_timeout != 1 || !stat.fenced) fail("no sub_timeout pulse in t+2 of the expiry");
    expire <= 1'b1;
    step(3);
    expire <= 1'b0;
    step(3);
    if (n_sub_timeout != 1) fail($sformatf("%0d sub_timeout pulses, expected 1", n_sub_timeout));
    fence_clear <= 1'b1;
    step(1);
    fence_clear <= 1'b0;
    if (fenced || blocked) fail("fence not cleared by fence_clear_i");
    // Quiesce
    held         <= 1'b1;
    queues_empty <= 1'b0;
    quiesce_req  <= 1'b1;
    step(1);
    if (!blocked) fail("blocked_o low in t+1 of the quiesce request");
    step(10);
    if (quiesce_ack) fail("quiesce acknowledged while a transaction is held");
    held <= 1'b0;
    step(3);
    if (quiesce_ack) fail("quiesce acknowledged with the queues not empty");
    queues_empty <= 1'b1;
    step(1);
    if (!quiesce_ack) fail("no quiesce acknowledge once nothing is held");
    held <= 1'b1;
    step(2);
    if (!quiesce_ack) fail("quiesce acknowledge fell while the request is high");
    held        <= 1'b0;
    quiesce_req <= 1'b0;
    step(2);
    if (quiesce_ack || blocked)
      fail("quiesce acknowledge or blocked_o not falling with the request");
    step(5);
    if (!idle) fail("not idle at the end");
    $display("si_ctrl_events: %0d fenced_rsp and %0d discard pulses checked", n_ans_pulses,
             n_disc_pulses);
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  localparam int unsigned BurstLens[5] = '{1, 8, 15, 16, 40};

  initial begin
    #(TimeoutCycles * 2ns);
    $error("time-out after %0d cycles", TimeoutCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
