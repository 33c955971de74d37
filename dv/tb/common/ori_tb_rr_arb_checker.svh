// ori_tb_rr_arb_checker: stimulus, reference arbiter and checks for one ori_rr_arb instance,
// from the document "Common cells and technology wrappers" (ori_rr_arb). Reference arbiter:
//   level of a requester = prio_i, a value above NumLevels - 1 counting as NumLevels - 1 (with
//   NumLevels = 1 prio_i is ignored); among the requesters of the highest level present, the
//   grant goes to the first at or after the pointer, wrapping at NumReq;
//   gnt_o one-hot or zero, gnt_valid_o = any request, gnt_idx_o = the granted index;
//   at the rising edge with update_i high and a grant, the pointer moves to one past the granted
//   index; otherwise it holds. The pointer resets to 0 (asynchronous reset).
// Besides the comparison with the reference, the checker tests the properties on their own:
// grant one-hot0 and only to a requester, no requester of a higher level passed over, and,
// while all levels are equal, every requester that keeps requesting is granted within NumReq
// used grants.
class ori_tb_rr_arb_checker #(
    int unsigned NumReq    = 4,
    int unsigned NumLevels = 1
) extends ori_tb_cell_pkg::ori_tb_cell_checker;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned PrioW = $clog2(NumLevels + 1);
  localparam int unsigned IdxW = $clog2(NumReq > 1 ? NumReq : 2);

  typedef logic [NumReq-1:0][PrioW-1:0] prio_t;

  virtual ori_tb_rr_arb_if #(NumReq, NumLevels) vif;
  int unsigned ptr;
  int unsigned cycles;
  bit equal_levels;  // fairness is checked
  int unsigned waits[NumReq];
  int unsigned max_wait;
  int last_used;  // index of the used grant of the last step, -1: none
  // Cover counters
  int unsigned num_used;  // grants with update_i
  int unsigned num_held;  // grants without update_i
  int unsigned num_idle_update;  // update_i, no request
  int unsigned num_prio_wins;  // a lower level passed over
  int unsigned num_wraps;  // grant below the pointer
  int unsigned num_clamped;  // prio_i above NumLevels-1
  int unsigned num_resets;

  function new(virtual ori_tb_rr_arb_if #(NumReq, NumLevels) bench_if);
    this.vif        = bench_if;
    ptr             = 0;
    errors          = 0;
    cycles          = 0;
    equal_levels    = 1'b0;
    max_wait        = 0;
    last_used       = -1;
    num_used        = 0;
    num_held        = 0;
    num_idle_update = 0;
    num_prio_wins   = 0;
    num_wraps       = 0;
    num_clamped     = 0;
    num_resets      = 0;
    foreach (waits[i]) waits[i] = 0;
  endfunction

  function string name();
    return $sformatf("rr_arb_n%0d_l%0d", NumReq, NumLevels);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s cycle %0d: %s", name(), cycles, msg);
  endfunction

  function int unsigned level_of(prio_t prio, int unsigned i);
    int unsigned value;
    value = 32'(prio[i]);
    return (value > NumLevels - 1) ? NumLevels - 1 : value;
  endfunction

  // Reference grant index, -1 when nothing is requested.
  function int expected_grant(logic [NumReq-1:0] req, prio_t prio);
    int unsigned top;
    int unsigned idx;
    top = 0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (req[i] && level_of(prio, i) > top) top = level_of(prio, i);
    end
    idx = ptr;
    for (int unsigned n = 0; n < NumReq; n++) begin
      if (req[idx] && level_of(prio, idx) == top) return int'(idx);
      idx = (idx + 1 == NumReq) ? 0 : idx + 1;
    end
    return -1;
  endfunction

  // Grant outputs against the reference and the properties, in the current cycle.
  function void check_grant(logic [NumReq-1:0] req, prio_t prio, int exp_idx);
    logic [NumReq-1:0] exp_gnt;
    exp_gnt = '0;
    if (exp_idx >= 0) exp_gnt[exp_idx] = 1'b1;
    if ($isunknown(
            {vif.gnt, vif.gnt_valid}
        ) || (vif.gnt_valid === 1'b1 && $isunknown(
            vif.gnt_idx
        ))) begin
      fail($sformatf("X on grant: gnt %b valid %b idx %b", vif.gnt, vif.gnt_valid, vif.gnt_idx));
      return;
    end
    if (!$onehot0(vif.gnt)) fail($sformatf("gnt_o %b not one-hot0", vif.gnt));
    if ((vif.gnt & ~req) != '0)
      fail($sformatf("gnt_o %b to a non-requester (req %b)", vif.gnt, req));
    for (int unsigned i = 0; i < NumReq; i++) begin
      for (int unsigned j = 0; j < NumReq; j++) begin
        if (vif.gnt[i] && req[j] && level_of(prio, j) > level_of(prio, i)) begin
          fail($sformatf(
               "grant to %0d (level %0d) over %0d (level %0d)",
               i,
               level_of(
                   prio, i
               ),
               j,
               level_of(
                   prio, j
               )
               ));
        end
      end
    end
    if (vif.gnt !== exp_gnt || vif.gnt_valid !== (req != '0) ||
        (exp_idx >= 0 && vif.gnt_idx !== IdxW'(exp_idx))) begin
      fail($sformatf(
           "req %b prio %h pointer %0d: gnt %b valid %b idx %0d, expected %b %b %0d",
           req,
           prio,
           ptr,
           vif.gnt,
           vif.gnt_valid,
           vif.gnt_idx,
           exp_gnt,
           req != '0,
           exp_idx
           ));
    end
  endfunction

  // One clock cycle with the given inputs; last_used is the index of a used grant (-1: none).
  task step(logic [NumReq-1:0] req, prio_t prio, bit update);
    int exp_idx;
    @(negedge vif.clk);
    vif.req    = req;
    vif.prio   = prio;
    vif.update = update;
    #1ns;
    exp_idx = expected_grant(req, prio);
    check_grant(req, prio, exp_idx);
    // Cover points
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (req[i] && 32'(prio[i]) > NumLevels - 1) num_clamped++;
    end
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (exp_idx >= 0 && req[i] && level_of(prio, i) < level_of(prio, exp_idx)) begin
        num_prio_wins++;
        break;
      end
    end
    if (exp_idx >= 0 && exp_idx < int'(ptr)) num_wraps++;
    if (exp_idx >= 0 && update) num_used++;
    if (exp_idx >= 0 && !update) num_held++;
    if (exp_idx < 0 && update) num_idle_update++;
    // Fairness: used grants to others while a requester keeps requesting.
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (!equal_levels || !req[i]) begin
        waits[i] = 0;
      end else if (exp_idx >= 0 && update) begin
        if (int'(i) == exp_idx) begin
          if (waits[i] + 1 > max_wait) max_wait = waits[i] + 1;
          waits[i] = 0;
        end else begin
          waits[i]++;
          if (waits[i] >= NumReq) begin
            fail($sformatf("requester %0d not granted within %0d used grants", i, NumReq));
          end
        end
      end
    end
    @(posedge vif.clk);
    cycles++;
    if (exp_idx >= 0 && update) ptr = (exp_idx + 1 == int'(NumReq)) ? 0 : exp_idx + 1;
    last_used = (update) ? exp_idx : -1;
  endtask

  function prio_t random_prio();
    prio_t prio;
    for (int unsigned i = 0; i < NumReq; i++) prio[i] = PrioW'($urandom);
    return prio;
  endfunction

  function prio_t equal_prio(logic [PrioW-1:0] value);
    prio_t prio;
    for (int unsigned i = 0; i < NumReq; i++) prio[i] = value;
    return prio;
  endfunction

  function logic [NumReq-1:0] random_req(int unsigned pct);
    logic [NumReq-1:0] req;
    for (int unsigned i = 0; i < NumReq; i++) req[i] = ($urandom_range(99) < pct);
    return req;
  endfunction

  task apply_reset(int unsigned length, bit mid_cycle);
    @(negedge vif.clk);
    if (mid_cycle) #2ns;
    vif.rst_n = 1'b0;
    ptr       = 0;
    foreach (waits[i]) waits[i] = 0;
    for (int unsigned i = 0; i < length; i++) begin
      @(negedge vif.clk);
      vif.req    = random_req(50);
      vif.prio   = random_prio();
      vif.update = 1'($urandom);
    end
    vif.update = 1'b0;
    vif.rst_n  = 1'b1;
    if (mid_cycle) num_resets++;
  endtask

  // Directed: the reset pointer holds without update_i, then a full rotation with all
  // requesting, then each single requester alone.
  task directed();
    for (int unsigned i = 0; i < 3; i++) step('1, equal_prio('0), 1'b0);
    for (int unsigned i = 0; i < 2 * NumReq + 1; i++) step('1, equal_prio('0), 1'b1);
    for (int unsigned i = 0; i < NumReq; i++) begin
      step(NumReq'(1) << i, random_prio(), 1'b1);
      step(NumReq'(1) << i, random_prio(), 1'b0);
    end
  endtask

  // Random requests, levels and updates.
  task random_phase(int unsigned length, int unsigned req_pct, int unsigned update_pct);
    equal_levels = (NumLevels == 1);
    for (int unsigned i = 0; i < length; i++) begin
      step(random_req(req_pct), random_prio(), $urandom_range(99) < update_pct);
    end
    equal_levels = 1'b0;
  endtask

  // Equal levels; a requester keeps its request until a used grant, new requests arrive at
  // random, and the fairness bound is checked.
  task fair_phase(int unsigned length, int unsigned new_pct, int unsigned update_pct);
    logic  [NumReq-1:0] req;
    prio_t              prio;
    equal_levels = 1'b1;
    prio         = equal_prio(PrioW'($urandom));
    req          = random_req(new_pct);
    for (int unsigned i = 0; i < length; i++) begin
      step(req, prio, $urandom_range(99) < update_pct);
      if (last_used >= 0) req[last_used] = 1'b0;
      req |= random_req(new_pct);
    end
    equal_levels = 1'b0;
  endtask

  // A requester at the lowest level keeps requesting while higher levels come and go.
  task priority_phase(int unsigned length);
    logic  [NumReq-1:0] req;
    prio_t              prio;
    for (int unsigned i = 0; i < length; i++) begin
      req     = random_req(40);
      prio    = random_prio();
      req[0]  = 1'b1;
      prio[0] = '0;
      step(req, prio, $urandom_range(99) < 80);
    end
  endtask

  task run();
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge (apply_reset then holds it), so that the asynchronous reset sees its edge.
    vif.rst_n = 1'b1;
    vif.rst_n <= #100ps 1'b0;
    vif.req    = '0;
    vif.prio   = '0;
    vif.update = 1'b0;
    #1ns;
    apply_reset(3, 1'b0);
    directed();
    random_phase(2000, 50, 70);
    fair_phase(2000, 30, 100);
    fair_phase(2000, 60, 60);
    priority_phase(1000);
    random_phase(300, 80, 50);
    apply_reset(2, 1'b1);
    directed();
    random_phase(2000, 20, 90);
    fair_phase(1000, 100, 80);
    // Idle inputs while the other instances of the bench still run.
    @(negedge vif.clk);
    vif.req    = '0;
    vif.update = 1'b0;
  endtask

  function void report();
    $display("INFO %s: %0d cycles, %0d used grants, %0d held grants, %0d idle updates", name(),
             cycles, num_used, num_held, num_idle_update);
    $display("INFO %s: %0d lower levels passed over, %0d wraps, %0d clamped levels, %0d %s",
             name(), num_prio_wins, num_wraps, num_clamped, num_resets, "resets under traffic");
    $display("RESULT %s_grants_to_serve %0d grants target <= %0d", name(), max_wait, NumReq);
    if (num_used == 0) fail("cover: no used grant");
    if (num_held == 0) fail("cover: no held grant");
    if (num_idle_update == 0) fail("cover: no update without a request");
    if (NumReq > 1 && num_wraps == 0) fail("cover: no wrap of the pointer");
    if (NumReq > 1 && NumLevels > 1 && num_prio_wins == 0) fail("cover: no level decided");
    if (NumLevels > 1 && num_clamped == 0) fail("cover: no level above NumLevels - 1");
    if (num_resets == 0) fail("cover: no reset under traffic");
    if (max_wait == 0) fail("cover: fairness never measured");
  endfunction
endclass
