// ori_tb_fifo_checker: stimulus, reference model and checks for one ori_fifo instance, from
// the document "Common cells and technology wrappers" (ori_fifo). The model is a queue:
//   wr_ready_o = level != Depth, from the state only (low when full, also with a read);
//   rd_valid_o = level != 0; rd_data_o = oldest entry; level_o = entries;
//   a write is taken on wr_valid_i && wr_ready_o, a read on rd_valid_o && rd_ready_i;
//   no fall-through: an entry written into an empty FIFO is readable the next cycle;
//   clr_i empties the FIFO at the next edge and takes precedence over a write or read;
//   rst_ni low empties it at once (asynchronous).
// Inputs change after the falling edge; outputs are compared 1 ns later, before the rising edge.
class ori_tb_fifo_checker #(
    int unsigned Depth = 4,
    int unsigned DataW = 16
) extends ori_tb_cell_pkg::ori_tb_cell_checker;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned LevelW = $clog2(Depth + 1);

  virtual ori_tb_fifo_if #(Depth, DataW) vif;
  logic [DataW-1:0] model[$];
  int unsigned cycles;
  // Cover counters
  int unsigned num_push;
  int unsigned num_pop;
  int unsigned num_full_rw;  // write and read offered when full
  int unsigned num_empty_rw;  // write and read offered when empty
  int unsigned num_wr_stall;  // write offered, FIFO full
  int unsigned num_rd_stall;  // entry present, read not taken
  int unsigned num_clr;
  int unsigned num_clr_rw;  // clear with a write or read
  int unsigned num_full_cycles;
  int unsigned num_resets;  // resets under traffic

  function new(virtual ori_tb_fifo_if #(Depth, DataW) bench_if);
    this.vif        = bench_if;
    errors          = 0;
    cycles          = 0;
    num_push        = 0;
    num_pop         = 0;
    num_full_rw     = 0;
    num_empty_rw    = 0;
    num_wr_stall    = 0;
    num_rd_stall    = 0;
    num_clr         = 0;
    num_clr_rw      = 0;
    num_full_cycles = 0;
    num_resets      = 0;
  endfunction

  function string name();
    return $sformatf("fifo_d%0d", Depth);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s cycle %0d: %s", name(), cycles, msg);
  endfunction

  // Outputs against the model, in the current cycle.
  function void check_outputs();
    int unsigned level;
    level = model.size();
    if ($isunknown({vif.wr_ready, vif.rd_valid, vif.level})) begin
      fail($sformatf(
           "X on outputs: wr_ready %b rd_valid %b level %b", vif.wr_ready, vif.rd_valid, vif.level
           ));
      return;
    end
    if (vif.wr_ready !== (level != Depth)) begin
      fail($sformatf("wr_ready_o %b with %0d entries", vif.wr_ready, level));
    end
    if (vif.rd_valid !== (level != 0)) begin
      fail($sformatf("rd_valid_o %b with %0d entries", vif.rd_valid, level));
    end
    if (vif.level !== LevelW'(level)) begin
      fail($sformatf("level_o %0d, expected %0d", vif.level, level));
    end
    if (level != 0 && vif.rd_data !== model[0]) begin
      fail($sformatf("rd_data_o %h, expected %h (level %0d)", vif.rd_data, model[0], level));
    end
  endfunction

  // One clock cycle with the given inputs.
  task step(bit wr_valid, bit rd_ready, bit clr);
    logic        [DataW-1:0] data;
    bit                      push;
    bit                      pop;
    int unsigned             level;
    @(negedge vif.clk);
    data         = DataW'({$urandom, $urandom});
    vif.wr_valid = wr_valid;
    vif.rd_ready = rd_ready;
    vif.clr      = clr;
    vif.wr_data  = data;
    #1ns;
    check_outputs();
    level = model.size();
    push  = wr_valid && (level != Depth);
    pop   = rd_ready && (level != 0);
    if (wr_valid && rd_ready && level == Depth) num_full_rw++;
    if (wr_valid && rd_ready && level == 0) num_empty_rw++;
    if (wr_valid && level == Depth) num_wr_stall++;
    if (!rd_ready && level != 0) num_rd_stall++;
    if (level == Depth) num_full_cycles++;
    if (clr) begin
      num_clr++;
      if (push || pop) num_clr_rw++;
    end
    @(posedge vif.clk);
    cycles++;
    if (clr) begin
      model.delete();
    end else begin
      if (pop) begin
        void'(model.pop_front());
        num_pop++;
      end
      if (push) begin
        model.push_back(data);
        num_push++;
      end
    end
  endtask

  // Reset of the given length; mid_cycle asserts it between edges with traffic on the inputs.
  task apply_reset(int unsigned length, bit mid_cycle);
    @(negedge vif.clk);
    if (mid_cycle) #2ns;
    vif.rst_n = 1'b0;
    model.delete();
    for (int unsigned i = 0; i < length; i++) begin
      #1ns;
      // The reset is asynchronous: the FIFO is empty while rst_ni is low.
      if (vif.wr_ready !== 1'b1 || vif.rd_valid !== 1'b0 || vif.level !== '0) begin
        fail($sformatf(
             "in reset: wr_ready %b rd_valid %b level %0d", vif.wr_ready, vif.rd_valid, vif.level));
      end
      @(negedge vif.clk);
      vif.wr_valid = 1'($urandom);
      vif.rd_ready = 1'($urandom);
      vif.clr      = 1'b0;
      vif.wr_data  = DataW'({$urandom, $urandom});
    end
    // Release with the inputs idle, so that the edge before the next step changes nothing.
    vif.wr_valid = 1'b0;
    vif.rd_ready = 1'b0;
    vif.rst_n    = 1'b1;
    if (mid_cycle) num_resets++;
  endtask

  // Directed: write and read together when empty and when full, clear while full.
  task directed();
    // Empty: the write is taken, the read is not (no fall-through).
    step(1'b1, 1'b1, 1'b0);
    step(1'b0, 1'b1, 1'b0);
    // Fill, then write and read together while full: only the read is taken.
    for (int unsigned i = 0; i < Depth; i++) step(1'b1, 1'b0, 1'b0);
    step(1'b1, 1'b1, 1'b0);
    step(1'b1, 1'b0, 1'b0);
    step(1'b1, 1'b1, 1'b0);
    // Clear while full, with a write and a read offered: the clear wins.
    step(1'b1, 1'b1, 1'b1);
    step(1'b0, 1'b0, 1'b0);
    // Refill and drain in order.
    for (int unsigned i = 0; i < Depth; i++) step(1'b1, 1'b0, 1'b0);
    for (int unsigned i = 0; i < Depth + 1; i++) step(1'b0, 1'b1, 1'b0);
  endtask

  // Random traffic; write and read probabilities in percent; clear with probability 1/128.
  task random_phase(int unsigned length, int unsigned wr_pct, int unsigned rd_pct);
    for (int unsigned i = 0; i < length; i++) begin
      step($urandom_range(99) < wr_pct, $urandom_range(99) < rd_pct, $urandom_range(127) == 0);
    end
  endtask

  task run();
    // rst_ni falls 1 ns into the simulation, before the first clock edge, so that the
    // asynchronous reset sees an edge.
    vif.rst_n = 1'b1;
    #1ns;
    vif.rst_n    = 1'b0;
    vif.clr      = 1'b0;
    vif.wr_valid = 1'b0;
    vif.rd_ready = 1'b0;
    vif.wr_data  = '0;
    apply_reset(3, 1'b0);
    directed();
    random_phase(1000, 50, 50);
    random_phase(1000, 90, 30);
    random_phase(500, 30, 90);
    apply_reset(2, 1'b1);
    random_phase(1000, 100, 100);
    random_phase(1000, 80, 80);
    random_phase(200, 100, 0);
    apply_reset(1, 1'b1);
    random_phase(1000, 60, 70);
    directed();
    // Idle inputs while the other instances of the bench still run.
    @(negedge vif.clk);
    vif.wr_valid = 1'b0;
    vif.rd_ready = 1'b0;
    vif.clr      = 1'b0;
  endtask

  // Every cover point must have been hit.
  function void report();
    $display("INFO %s: %0d cycles, %0d writes, %0d reads", name(), cycles, num_push, num_pop);
    $display("INFO %s: write+read offered %0d times when full, %0d when empty", name(),
             num_full_rw, num_empty_rw);
    $display("INFO %s: %0d write stalls, %0d read stalls, %0d full cycles", name(), num_wr_stall,
             num_rd_stall, num_full_cycles);
    $display("INFO %s: %0d clears (%0d with traffic), %0d resets under traffic", name(), num_clr,
             num_clr_rw, num_resets);
    if (num_full_rw == 0) fail("cover: no write and read offered when full");
    if (num_empty_rw == 0) fail("cover: no write and read offered when empty");
    if (num_wr_stall == 0) fail("cover: no write backpressure");
    if (num_rd_stall == 0) fail("cover: no read stall");
    if (num_clr_rw == 0) fail("cover: no clear with traffic");
    if (num_resets == 0) fail("cover: no reset under traffic");
    if (num_full_cycles == 0) fail("cover: never full");
  endfunction
endclass
