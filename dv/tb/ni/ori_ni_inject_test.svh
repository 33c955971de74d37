// ori_ni_inject_test: injection side of ori_ni_flit_port (network document,
// "ori_ni_flit_port", "Injection"). The NI agent's source presents packets of random length on
// the three classes, interleaved; the link agent's receiver takes the flits on out_fwd_o and
// returns credits after a random delay. Every cycle the scoreboard checks:
//   - out_fwd_o: valid one-hot0 (at most one flit per cycle); the flit equals the testbench
//     encoding (ori_tb_flit_pkg) of header {head, tail, poison 0, vc = class, dst, src =
//     NodeId} and payload of the oldest flit accepted on that class (order within a class);
//   - no flit on a VC without a credit (counter from the receiver depth vc_depth, a returned
//     credit usable in the cycle it arrives);
//   - inj_ready_o[c] exactly while the class queue of two entries is not full;
//   - latency: a flit accepted in cycle t appears in t+2 or later, exactly t+2 at zero load
//     (the class queue is a register stage, no bypass).
// Phases: zero-load latency, one-class and three-class throughput with immediate credits,
// random traffic with random credit delays and a reset under traffic. Figures: RESULT lines.
class ori_ni_inject_test;

  localparam int unsigned NumVc = ori_tb_flit_pkg::NumVc;

  typedef struct {
    bit                       head;
    bit                       tail;
    int unsigned              dst;
    ori_tb_flit_pkg::cw_vec_t payload;
    int unsigned              acc;
  } exp_t;

  string                                name;
  virtual ori_ni_tb_if                  vif;
  virtual ori_link_if                   lvif;
  virtual ori_ni_if                     nvif;
  ori_tb_flit_pkg::tb_cfg_t             c;
  int unsigned                          node_id;
  ori_ni_agent_pkg::ori_ni_source       src;
  ori_link_agent_pkg::ori_link_receiver rcv;

  exp_t                                 exp_q         [NumVc] [$];
  int                                   credits       [NumVc];
  int unsigned                          errors;
  int unsigned                          out_flits;
  int unsigned                          cov_no_credit;
  int unsigned                          cov_not_ready;
  int unsigned                          cov_resets;
  // Figures
  bit                                   zero_load;
  int unsigned                          zl_max_lat;
  int unsigned                          zl_samples;
  bit                                   measure_tput;
  int unsigned                          tput_first;
  int unsigned                          tput_last;
  int unsigned                          tput_flits;

  function new(string name, virtual ori_ni_tb_if vif, virtual ori_link_if lvif,
               virtual ori_ni_if nvif, int unsigned cfg_idx, int unsigned node_id);
    this.name     = name;
    this.vif      = vif;
    this.lvif     = lvif;
    this.nvif     = nvif;
    this.c        = ori_tb_flit_pkg::tb_cfg(cfg_idx);
    this.node_id  = node_id;
    src           = new("source", nvif);
    rcv           = new(lvif, 0, c.vc_depth);
    errors        = 0;
    out_flits     = 0;
    cov_no_credit = 0;
    cov_not_ready = 0;
    cov_resets    = 0;
    zero_load     = 1'b0;
    zl_max_lat    = 0;
    zl_samples    = 0;
    measure_tput  = 1'b0;
    tput_first    = 0;
    tput_last     = 0;
    tput_flits    = 0;
    clear_state();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s: cycle %0d: %s", name, vif.cycle, msg);
  endfunction

  function void clear_state();
    for (int unsigned v = 0; v < NumVc; v++) begin
      exp_q[v].delete();
      credits[v] = int'(c.vc_depth);
    end
  endfunction

  function int unsigned in_flight();
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < NumVc; v++) n += exp_q[v].size();
    return n;
  endfunction

  // The flit leaving the link register in cycle k (granted in k-1).
  protected function void check_out(int unsigned k);
    logic                       [NumVc-1:0] valid;
    int unsigned                            v;
    exp_t                                   x;
    ori_tb_flit_pkg::flit_vec_t             want;
    ori_tb_flit_pkg::flit_vec_t             got;
    valid = lvif.valid;
    if ($isunknown(valid) || !$onehot0(valid)) begin
      fail($sformatf("out_fwd_o valid %b not one-hot0", valid));
      return;
    end
    if (valid == '0) return;
    v = 0;
    for (int unsigned i = 0; i < NumVc; i++) if (valid[i]) v = i;
    out_flits++;
    if (credits[v] <= 0) fail($sformatf("VC %0d: flit sent without a credit", v));
    credits[v]--;
    if (exp_q[v].size() == 0) begin
      fail($sformatf("VC %0d: flit %h not accepted on class %0d", v, lvif.flit, v));
      return;
    end
    x = exp_q[v].pop_front();
    want = ori_tb_flit_pkg::make_flit(
        c, ori_tb_flit_pkg::make_hdr(x.head, x.tail, 1'b0, v, x.dst, node_id), x.payload);
    got = lvif.flit & ori_tb_flit_pkg::flit_mask(c);
    if (got !== want) begin
      fail($sformatf(
           "VC %0d: flit %h, expected %h %s (accepted in cycle %0d)",
           v,
           got,
           want,
           ori_tb_flit_pkg::hdr_str(
               ori_tb_flit_pkg::make_hdr(x.head, x.tail, 1'b0, v, x.dst, node_id)
           ),
           x.acc
           ));
    end
    if (k < x.acc + 2)
      fail($sformatf("VC %0d: flit accepted in cycle %0d out in %0d", v, x.acc, k));
    if (zero_load) begin
      zl_samples++;
      if (k - x.acc > zl_max_lat) zl_max_lat = k - x.acc;
      if (k - x.acc != 2) begin
        fail($sformatf("VC %0d: zero-load latency %0d cycles (accepted in %0d)", v, k - x.acc, x.acc
             ));
      end
    end
    if (measure_tput) begin
      if (tput_flits == 0) tput_first = k;
      tput_last = k;
      tput_flits++;
    end
  endfunction

  protected function void check_credits_in();
    for (int unsigned v = 0; v < NumVc; v++) begin
      if (lvif.credit[v] === 1'b1) begin
        credits[v]++;
        if (credits[v] > int'(c.vc_depth)) fail($sformatf("VC %0d: credit beyond depth", v));
      end
    end
  endfunction

  // inj_ready_o against the class queue: entries accepted and not yet on the link.
  protected function void check_accept(int unsigned k);
    bit want_ready;
    for (int unsigned v = 0; v < NumVc; v++) begin
      want_ready = (exp_q[v].size() < 2);
      if (nvif.inj_ready[v] !== want_ready) begin
        fail($sformatf(
             "class %0d: inj_ready_o %b with %0d flits in the class queue",
             v,
             nvif.inj_ready[v],
             exp_q[v].size()
             ));
      end
      if (nvif.inj_valid[v] === 1'b1 && nvif.inj_ready[v] !== 1'b1) cov_not_ready++;
      if (exp_q[v].size() > 0 && credits[v] == 0) cov_no_credit++;
      if (nvif.inj_valid[v] === 1'b1 && nvif.inj_ready[v] === 1'b1) begin
        exp_q[v].push_back('{head: nvif.inj_head[v], tail: nvif.inj_tail[v],
                           dst: int'(nvif.inj_node[v]),
                           payload: ori_tb_flit_pkg::cw_vec_t'(nvif.inj_payload[v]), acc: k});
      end
    end
  endfunction

  task monitor();
    int unsigned k;
    forever begin
      @(posedge vif.clk_i);
      k = vif.cycle;
      if (vif.rst_ni !== 1'b1) begin
        if (vif.rst_ni === 1'b0 && lvif.valid !== '0) begin
          fail($sformatf("out_fwd_o valid %b in reset", lvif.valid));
        end
        clear_state();
        continue;
      end
      check_out(k);
      check_credits_in();
      check_accept(k);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  function void pkt(int unsigned cls, int unsigned len);
    ori_ni_agent_pkg::ori_ni_packet p;
    p = new(0, node_id, $urandom_range(c.num_routers - 1), cls, len, c.data_w, vif.cycle);
    src.send(p);
  endfunction

  task drain(string what, int unsigned limit = 4000);
    int unsigned n;
    n = 0;
    while (!(src.idle() && in_flight() == 0 && rcv.credits_returned() && credits_home()) &&
           n < limit) begin
      @(posedge vif.clk_i);
      n++;
    end
    repeat (3) @(posedge vif.clk_i);
    if (n >= limit) begin
      fail($sformatf(
           "%s: not drained after %0d cycles (%0d packets at the source, %0d flits in the port)",
           what,
           limit,
           src.pending(),
           in_flight()
           ));
    end
  endtask

  function bit credits_home();
    for (int unsigned v = 0; v < NumVc; v++) if (credits[v] != int'(c.vc_depth)) return 1'b0;
    return 1'b1;
  endfunction

  task phase_zero_load();
    rcv.set_delay(0, 0);
    src.gap_pct = 0;
    zero_load   = 1'b1;
    for (int unsigned v = 0; v < NumVc; v++) begin
      for (int unsigned len = 1; len <= 4; len++) begin
        pkt(v, len);
        drain("zero load");
        repeat (3) @(posedge vif.clk_i);
      end
    end
    zero_load = 1'b0;
  endtask

  task phase_throughput(int unsigned classes, output real tput);
    rcv.set_delay(0, 0);
    src.gap_pct  = 0;
    tput_flits   = 0;
    measure_tput = 1'b1;
    for (int unsigned i = 0; i < 12; i++) begin
      for (int unsigned v = 0; v < classes; v++) pkt(v, 16);
    end
    drain("throughput");
    measure_tput = 1'b0;
    tput         = real'(tput_flits) / real'(tput_last - tput_first + 1);
  endtask

  task phase_random(int unsigned npkts);
    src.gap_pct = 30;
    rcv.set_delay(0, 6);
    for (int unsigned i = 0; i < npkts; i++) begin
      pkt($urandom_range(NumVc - 1), $urandom_range(8, 1));
      while (src.pending() > 12) @(posedge vif.clk_i);
      if (i == npkts / 3) rcv.set_delay(0, 20);
      if (i == npkts / 2) begin
        repeat ($urandom_range(10, 3)) @(posedge vif.clk_i);
        @(posedge vif.clk_i);
        vif.rst_ni <= 1'b0;
        repeat (3) @(posedge vif.clk_i);
        vif.rst_ni <= 1'b1;
        cov_resets++;
        rcv.set_delay(0, 4);
      end
    end
    drain("random traffic", 20000);
  endtask

  task run();
    real   tput1;
    real   tput3;
    string cfg_name;
    cfg_name   = (c.idx == 2) ? "hub" : "edge";
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    vif.rst_ni = 1'b1;
    vif.rst_ni <= #100ps 1'b0;
    fork
      src.run();
      rcv.run();
      monitor();
    join_none
    repeat (5) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
    phase_zero_load();
    phase_throughput(1, tput1);
    phase_throughput(3, tput3);
    phase_random(3000);
    $display("RESULT ni_inject_latency_%s %0d cycles target <= 2", cfg_name, zl_max_lat);
    $display("RESULT ni_inject_throughput_1vc_%s %0.3f flits/cycle target >= 1.0", cfg_name, tput1);
    $display("RESULT ni_inject_throughput_3vc_%s %0.3f flits/cycle target >= 1.0", cfg_name, tput3);
    if (zl_samples == 0) fail("no zero-load sample");
    if (tput1 < 1.0) fail($sformatf("one-class injection throughput %0.3f", tput1));
    if (tput3 < 1.0) fail($sformatf("three-class injection throughput %0.3f", tput3));
    if (rcv.errors != 0) fail($sformatf("link receiver reported %0d errors", rcv.errors));
    if (cov_no_credit == 0) fail("no cycle with a class waiting for a credit");
    if (cov_not_ready == 0) fail("no cycle with inj_ready_o low while the source waited");
    if (cov_resets == 0) fail("no reset under traffic");
    $display("%s: %0d flits out, %0d cycles waiting for a credit, %0d not ready, %0d resets", name,
             out_flits, cov_no_credit, cov_not_ready, cov_resets);
  endtask

endclass
