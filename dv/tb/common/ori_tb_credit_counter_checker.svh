// ori_tb_credit_counter_checker: stimulus, reference model and checks for one
// ori_credit_counter instance, from the documents "Common cells and technology wrappers"
// (ori_credit_counter) and "Flit, SECDED code and link" (section "Credit flow control"). Model:
//   count resets to Depth (asynchronous reset); consume_i takes one credit, return_i gives one
//   back, both in one cycle leave the count unchanged;
//   avail_o = count > 0 or return_i (zero bubble), full_o = count == Depth, count_o = count.
// The stimulus is legal: a consume only with avail_o, a return only while a credit is
// outstanding. A loop phase returns every credit exactly LoopCycles after its consume, as the
// link does, and measures the consume rate.
class ori_tb_credit_counter_checker #(
    int unsigned Depth = 6
) extends ori_tb_cell_pkg::ori_tb_cell_checker;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned LoopCycles = 3;  // grant, link register, receiver, credit register
  localparam int unsigned CountW = $clog2(Depth + 1);

  virtual ori_tb_credit_counter_if #(Depth) vif;
  int unsigned                              count;
  int unsigned                              cycles;
  real                                      loop_rate;
  bit                                       last_consumed;  // consume of the last step
  // Cover counters
  int unsigned                              num_zero_bubble;  // count 0, return and consume
  int unsigned                              num_empty_stall;  // count 0, no return: no credit
  int unsigned                              num_both;  // consume and return, count > 0
  int unsigned                              num_full_cycles;
  int unsigned                              num_resets;

  function new(virtual ori_tb_credit_counter_if #(Depth) bench_if);
    this.vif        = bench_if;
    count           = Depth;
    errors          = 0;
    cycles          = 0;
    loop_rate       = 0.0;
    last_consumed   = 1'b0;
    num_zero_bubble = 0;
    num_empty_stall = 0;
    num_both        = 0;
    num_full_cycles = 0;
    num_resets      = 0;
  endfunction

  function string name();
    return $sformatf("credit_counter_d%0d", Depth);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s cycle %0d: %s", name(), cycles, msg);
  endfunction

  function void check_outputs(bit ret);
    if ($isunknown({vif.avail, vif.full, vif.count})) begin
      fail($sformatf("X on outputs: avail %b full %b count %b", vif.avail, vif.full, vif.count));
      return;
    end
    if (vif.avail !== (count > 0 || ret)) begin
      fail($sformatf("avail_o %b with count %0d, return_i %b", vif.avail, count, ret));
    end
    if (vif.full !== (count == Depth)) begin
      fail($sformatf("full_o %b with count %0d", vif.full, count));
    end
    if (vif.count !== CountW'(count)) begin
      fail($sformatf("count_o %0d, expected %0d", vif.count, count));
    end
    if (32'(vif.count) > Depth) fail($sformatf("count_o %0d above Depth", vif.count));
  endfunction

  // One cycle. want_consume is dropped without a credit and want_return while none is
  // outstanding, so the stimulus stays legal; last_consumed reports what was taken.
  task step(bit want_consume, bit want_return);
    bit ret;
    bit consume;
    ret     = want_return && (count < Depth);
    consume = want_consume && (count > 0 || ret);
    @(negedge vif.clk);
    vif.consume = consume;
    vif.ret     = ret;
    #1ns;
    check_outputs(ret);
    if (count == 0 && ret && consume) num_zero_bubble++;
    if (count == 0 && !ret) num_empty_stall++;
    if (count > 0 && ret && consume) num_both++;
    if (count == Depth) num_full_cycles++;
    @(posedge vif.clk);
    cycles++;
    count         = count - int'(consume) + int'(ret);
    last_consumed = consume;
  endtask

  task apply_reset(int unsigned length, bit mid_cycle);
    @(negedge vif.clk);
    if (mid_cycle) #2ns;
    vif.rst_n = 1'b0;
    count     = Depth;
    for (int unsigned i = 0; i < length; i++) begin
      #1ns;
      if (vif.count !== CountW'(Depth) || vif.full !== 1'b1) begin
        fail($sformatf("in reset: count %0d full %b", vif.count, vif.full));
      end
      @(negedge vif.clk);
      vif.consume = 1'($urandom);
      vif.ret     = 1'($urandom);
    end
    vif.consume = 1'b0;
    vif.ret     = 1'b0;
    vif.rst_n   = 1'b1;
    if (mid_cycle) num_resets++;
  endtask

  // Directed: drain to 0, a stall, zero-bubble consume of an arriving credit, refill.
  task directed();
    for (int unsigned i = 0; i < Depth; i++) step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b1, 1'b0);  // no credit: dropped by the stimulus, avail_o checked low
    for (int unsigned i = 0; i < 3; i++) step(1'b1, 1'b1);  // count stays 0
    for (int unsigned i = 0; i < Depth; i++) step(1'b0, 1'b1);
    step(1'b0, 1'b0);
  endtask

  task random_phase(int unsigned length, int unsigned consume_pct, int unsigned return_pct);
    for (int unsigned i = 0; i < length; i++) begin
      step($urandom_range(99) < consume_pct, $urandom_range(99) < return_pct);
    end
  endtask

  // Credits come back exactly LoopCycles after their consume; the sender consumes whenever
  // it can. Rate = consumes per cycle over the phase after the first LoopCycles cycles.
  task loop_phase(int unsigned length);
    bit          in_flight[$];
    int unsigned taken;
    for (int unsigned i = 0; i < LoopCycles; i++) in_flight.push_back(1'b0);
    taken = 0;
    for (int unsigned i = 0; i < length + LoopCycles; i++) begin
      step(1'b1, in_flight.pop_front());
      in_flight.push_back(last_consumed);
      if (i >= LoopCycles) taken += int'(last_consumed);
    end
    // Let the credits still on the link come home.
    while (in_flight.size() != 0) step(1'b0, in_flight.pop_front());
    loop_rate = real'(taken) / real'(length);
  endtask

  task run();
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge (apply_reset then holds it), so that the asynchronous reset sees its edge.
    vif.rst_n = 1'b1;
    vif.rst_n <= #100ps 1'b0;
    vif.consume = 1'b0;
    vif.ret     = 1'b0;
    #1ns;
    apply_reset(3, 1'b0);
    directed();
    random_phase(1000, 50, 50);
    random_phase(1000, 80, 30);
    random_phase(1000, 30, 80);
    random_phase(300, 100, 100);
    apply_reset(2, 1'b1);
    loop_phase(1000);
    random_phase(500, 90, 60);
    apply_reset(1, 1'b1);
    directed();
    random_phase(500, 60, 60);
    // Idle inputs while the other instances of the bench still run.
    @(negedge vif.clk);
    vif.consume = 1'b0;
    vif.ret     = 1'b0;
  endtask

  function void report();
    $display("INFO %s: %0d cycles, %0d zero-bubble consumes, %0d stalls at 0, %0d %s", name(),
             cycles, num_zero_bubble, num_empty_stall, num_both, "consume+return above 0");
    $display("INFO %s: %0d full cycles, %0d resets under traffic", name(), num_full_cycles,
             num_resets);
    // One VC streams one flit per cycle when the loop fits in the buffer (flit document).
    if (Depth >= LoopCycles) begin
      $display("RESULT %s_loop%0d_rate %0.3f flits/cycle target >= 1.000", name(), LoopCycles,
               loop_rate);
      if (loop_rate < 1.0) fail($sformatf("credit loop rate %0.3f below 1", loop_rate));
    end else begin
      $display("INFO %s: credit loop rate %0.3f flits/cycle", name(), loop_rate);
    end
    if (num_zero_bubble == 0) fail("cover: no zero-bubble consume");
    if (num_empty_stall == 0) fail("cover: no cycle without credit");
    if (Depth > 1 && num_both == 0) fail("cover: no consume and return together above 0");
    if (num_full_cycles == 0) fail("cover: never full");
    if (num_resets == 0) fail("cover: no reset under traffic");
  endfunction
endclass
