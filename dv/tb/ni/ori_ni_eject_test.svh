// ori_ni_eject_test: ejection side of ori_ni_flit_port (network document, "ori_ni_flit_port",
// "Ejection"; router document, "Errors", with the dst check). The link agent's driver sends
// flits on in_fwd_i with the credit discipline of the flit document (depth ni_depth); the NI
// agent's sink takes them with random ej_ready backpressure. Every cycle the scoreboard runs
// the reference arrival model (ori_ni_arrival_model) on the flit seen on the link and checks:
//   - hdr_err_o in the cycle of arrival (kind, VC, syndrome, src, dst; none when no event);
//   - ej_valid_o[c] exactly while a flit of VC c that arrived in an earlier cycle is waiting
//     (so a flit arriving in cycle t is offered in t+1, and the order per VC);
//   - ej_flit_o contents {head, tail, poison, node = src, payload} of every flit taken;
//   - pl_err_o: each expected payload event once, between arrival and the cycle after the
//     take, nothing else;
//   - credits: never one before its flit was taken or discarded, all home at the end.
// err_mode adds the directed error scenarios and a random error mix; reset is asserted under
// traffic in both modes. Figures: ejection latency and one-VC throughput (RESULT lines).
class ori_ni_eject_test;

  localparam int unsigned NumVc = ori_tb_flit_pkg::NumVc;

  typedef struct {
    ori_ni_ej_exp_t e;
    int unsigned    arr;
    int unsigned    seq;
  } exp_t;

  typedef struct {
    ori_pkg::err_evt_t evt;
    int unsigned       arr;
    int unsigned       seq;
  } pl_exp_t;

  string                              name;
  virtual ori_ni_tb_if                vif;
  virtual ori_link_if                 lvif;
  virtual ori_ni_if                   nvif;
  ori_tb_flit_pkg::tb_cfg_t           c;
  int unsigned                        node_id;
  bit                                 err_mode;
  ori_link_agent_pkg::ori_link_driver drv;
  ori_ni_agent_pkg::ori_ni_sink       sink;
  ori_ni_arrival_model                model;
  ori_ni_pkt_gen                      gen;

  exp_t                               exp_q                    [NumVc] [$];
  pl_exp_t                            pl_q                     [NumVc] [$];
  int unsigned                        take_cycle[int unsigned];
  int unsigned                        owed                     [NumVc];
  int unsigned                        returned                 [NumVc];
  int unsigned                        seq;
  int unsigned                        errors;
  // Coverage of the scenarios
  int unsigned                        cov_hdr_evt              [    8];
  int unsigned                        cov_pl_evt               [    8];
  int unsigned                        cov_rebuilt;
  int unsigned                        cov_from_drain;
  int unsigned                        cov_disc;
  int unsigned                        cov_poison_out;
  int unsigned                        cov_stall;
  int unsigned                        cov_full;
  int unsigned                        cov_resets;
  // Figures
  bit                                 measure_lat;
  int unsigned                        max_lat;
  int unsigned                        lat_samples;
  bit                                 measure_tput;
  int unsigned                        tput_first;
  int unsigned                        tput_last;
  int unsigned                        tput_flits;

  function new(string name, virtual ori_ni_tb_if vif, virtual ori_link_if lvif,
               virtual ori_ni_if nvif, int unsigned cfg_idx, int unsigned node_id, bit err_mode);
    this.name      = name;
    this.vif       = vif;
    this.lvif      = lvif;
    this.nvif      = nvif;
    this.c         = ori_tb_flit_pkg::tb_cfg(cfg_idx);
    this.node_id   = node_id;
    this.err_mode  = err_mode;
    drv            = new(lvif, 0, c.ni_depth);
    sink           = new("sink", nvif, node_id);
    sink.keep_pkts = 1'b0;
    model          = new(c, node_id, 1'b1);
    gen            = new(c, node_id);
    seq            = 0;
    errors         = 0;
    cov_rebuilt    = 0;
    cov_from_drain = 0;
    cov_disc       = 0;
    cov_poison_out = 0;
    cov_stall      = 0;
    cov_full       = 0;
    cov_resets     = 0;
    for (int unsigned k = 0; k < 8; k++) begin
      cov_hdr_evt[k] = 0;
      cov_pl_evt[k]  = 0;
    end
    measure_lat  = 1'b0;
    max_lat      = 0;
    lat_samples  = 0;
    measure_tput = 1'b0;
    tput_flits   = 0;
    tput_first   = 0;
    tput_last    = 0;
    clear_state();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s: cycle %0d: %s", name, vif.cycle, msg);
  endfunction

  function void clear_state();
    model.reset();
    for (int unsigned v = 0; v < NumVc; v++) begin
      exp_q[v].delete();
      pl_q[v].delete();
      owed[v]     = 0;
      returned[v] = 0;
    end
    take_cycle.delete();
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < NumVc; v++) begin
      n += exp_q[v].size() + pl_q[v].size() + (owed[v] - returned[v]);
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Scoreboard, one step per rising edge (values of the cycle that the edge ends)
  // ------------------------------------------------------------------------------------------
  protected function void check_credits(int unsigned k);
    for (int unsigned v = 0; v < NumVc; v++) begin
      if (lvif.credit[v] === 1'b1) begin
        returned[v]++;
        if (returned[v] > owed[v]) begin
          fail($sformatf(
               "VC %0d: credit %0d returned, only %0d flits taken or discarded",
               v,
               returned[v],
               owed[v]
               ));
          returned[v] = owed[v];
        end
      end
    end
  endfunction

  protected function void check_ejection(int unsigned k);
    bit                                    should;
    exp_t                                  x;
    logic [ori_ni_agent_pkg::MaxDataW-1:0] pl;
    for (int unsigned v = 0; v < NumVc; v++) begin
      should = (exp_q[v].size() > 0) && (exp_q[v][0].arr < k);
      if (nvif.ej_valid[v] !== should) begin
        fail($sformatf(
             "VC %0d: ej_valid_o %b, expected %0d (%0d flits waiting%s)",
             v,
             nvif.ej_valid[v],
             should,
             exp_q[v].size(),
             exp_q[v].size() > 0 ? $sformatf(
                 ", oldest arrived in cycle %0d", exp_q[v][0].arr
             ) : ""
             ));
      end
      if (should && nvif.ej_valid[v] === 1'b1 && nvif.ej_ready[v] !== 1'b1) cov_stall++;
      if (exp_q[v].size() >= c.ni_depth) cov_full++;
      if (!(should && nvif.ej_valid[v] === 1'b1 && nvif.ej_ready[v] === 1'b1)) continue;
      x  = exp_q[v].pop_front();
      pl = x.e.payload[ori_ni_agent_pkg::MaxDataW-1:0];
      if (nvif.ej_head[v] !== x.e.head || nvif.ej_tail[v] !== x.e.tail ||
          nvif.ej_poison[v] !== x.e.poison || int'(nvif.ej_node[v]) != int'(x.e.node) ||
          nvif.ej_payload[v] !== pl) begin
        fail($sformatf(
             {
               "VC %0d: ej_flit_o {head %b tail %b poison %b node %0d payload %h},",
               " expected {%0d %0d %0d %0d %h} (arrived in cycle %0d)"
             },
             v,
             nvif.ej_head[v],
             nvif.ej_tail[v],
             nvif.ej_poison[v],
             nvif.ej_node[v],
             nvif.ej_payload[v],
             x.e.head,
             x.e.tail,
             x.e.poison,
             x.e.node,
             pl,
             x.arr
             ));
      end
      if (x.e.poison) cov_poison_out++;
      take_cycle[x.seq] = k;
      owed[v]++;
      if (measure_lat) begin
        lat_samples++;
        if (k - x.arr > max_lat) max_lat = k - x.arr;
      end
      if (measure_tput && v == 0) begin
        if (tput_flits == 0) tput_first = k;
        tput_last = k;
        tput_flits++;
      end
    end
  endfunction

  protected function void check_pl_events(int unsigned k);
    ori_pkg::err_evt_t got;
    pl_exp_t           x;
    int unsigned       v;
    got = vif.pl_err;
    if ($isunknown(got.kind)) begin
      fail("pl_err_o.kind unknown");
    end else if (got.kind != ori_pkg::ErrNone) begin
      v = got.vc;
      if (v >= NumVc || pl_q[v].size() == 0 || pl_q[v][0].arr > k) begin
        fail($sformatf("unexpected payload event %s", ori_ni_arrival_model::evt_str(got)));
      end else begin
        x = pl_q[v].pop_front();
        if (got !== x.evt) begin
          fail($sformatf(
               "payload event %s, expected %s (flit arrived in cycle %0d)",
               ori_ni_arrival_model::evt_str(
                   got
               ),
               ori_ni_arrival_model::evt_str(
                   x.evt
               ),
               x.arr
               ));
        end
        cov_pl_evt[got.kind]++;
      end
    end
    for (int unsigned w = 0; w < NumVc; w++) begin
      if (pl_q[w].size() > 0 && take_cycle.exists(
              pl_q[w][0].seq
          ) && k > take_cycle[pl_q[w][0].seq] + 1) begin
        x = pl_q[w].pop_front();
        fail($sformatf(
             "payload event %s missing (flit arrived in cycle %0d, taken in %0d)",
             ori_ni_arrival_model::evt_str(
                 x.evt
             ),
             x.arr,
             take_cycle[x.seq]
             ));
      end
    end
  endfunction

  protected function void check_arrival(int unsigned k);
    logic              [NumVc-1:0] valid;
    ori_ni_arr_res_t               r;
    ori_ni_ej_exp_t                e;
    ori_pkg::err_evt_t             got;
    int unsigned                   v;
    valid = lvif.valid;
    got   = vif.hdr_err;
    if (valid == '0) begin
      if (got.kind !== ori_pkg::ErrNone) begin
        fail($sformatf("header event %s without a flit", ori_ni_arrival_model::evt_str(got)));
      end
      return;
    end
    v = 0;
    for (int unsigned i = 0; i < NumVc; i++) if (valid[i]) v = i;
    r = model.arrive(v, lvif.flit & ori_tb_flit_pkg::flit_mask(c));
    if ((r.evt.kind == ori_pkg::ErrNone) ? (got.kind !== ori_pkg::ErrNone) : (got !== r.evt)) begin
      fail($sformatf(
           "VC %0d flit %h: header event %s, expected %s",
           v,
           lvif.flit & ori_tb_flit_pkg::flit_mask(
               c
           ),
           ori_ni_arrival_model::evt_str(
               got
           ),
           ori_ni_arrival_model::evt_str(
               r.evt
           )
           ));
    end
    if (r.evt.kind != ori_pkg::ErrNone) begin
      cov_hdr_evt[r.evt.kind]++;
    end
    if (r.rebuilt) cov_rebuilt++;
    if (r.from_drain) cov_from_drain++;
    if (r.disc) begin
      cov_disc++;
      owed[v]++;
    end
    if (r.acc) begin
      e = model.eject(v, r.flit);
      seq++;
      exp_q[v].push_back('{e: e, arr: k, seq: seq});
      if (e.evt.kind != ori_pkg::ErrNone) pl_q[v].push_back('{evt: e.evt, arr: k, seq: seq});
    end
  endfunction

  task monitor();
    int unsigned k;
    forever begin
      @(posedge vif.clk_i);
      k = vif.cycle;
      if (vif.rst_ni !== 1'b1) begin
        if (vif.rst_ni === 1'b0 && nvif.ej_valid !== '0) begin
          fail($sformatf("ej_valid_o %b in reset", nvif.ej_valid));
        end
        clear_state();
        continue;
      end
      check_credits(k);
      check_ejection(k);
      check_arrival(k);
      check_pl_events(k);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  task reset_cycles(int unsigned n);
    @(posedge vif.clk_i);
    vif.rst_ni <= 1'b0;
    repeat (n) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    @(posedge vif.clk_i);
  endtask

  function void send(ori_link_agent_pkg::ori_link_item items[$]);
    foreach (items[i]) drv.push(items[i]);
  endfunction

  function void pkt(int unsigned vc, int unsigned len, ori_ni_err_kind_e errs[$] = {},
                    bit poison = 1'b0, bit no_head = 1'b0);
    ori_link_agent_pkg::ori_link_item items[$];
    gen.packet(vc, len, node_id, poison, no_head, errs, items);
    send(items);
  endfunction

  // Waits until everything sent has been delivered and every credit is home.
  task drain(string what, int unsigned limit = 4000);
    int unsigned n;
    n = 0;
    while (!(drv.idle() && outstanding() == 0 && drv.credits_full()) && n < limit) begin
      @(posedge vif.clk_i);
      n++;
    end
    repeat (4) @(posedge vif.clk_i);
    if (n >= limit) begin
      fail($sformatf(
           "%s: not drained after %0d cycles (%0d queued, %0d outstanding)",
           what,
           limit,
           drv.queued(),
           outstanding()
           ));
      for (int unsigned v = 0; v < NumVc; v++) begin
        $display("  VC %0d: %0d waiting, %0d payload events due, credits %0d of %0d home", v,
                 exp_q[v].size(), pl_q[v].size(), returned[v], owed[v]);
      end
    end
  endtask

  function int unsigned hdr_cov(ori_pkg::err_type_e k);
    return cov_hdr_evt[k];
  endfunction

  function int unsigned pl_cov(ori_pkg::err_type_e k);
    return cov_pl_evt[k];
  endfunction

  function void expect_delta(string what, int unsigned n_before, int unsigned n_after,
                             int unsigned lo, int unsigned hi);
    if (n_after - n_before < lo || n_after - n_before > hi) begin
      fail($sformatf("scenario %s: count %0d, expected %0d .. %0d", what, n_after - n_before, lo, hi
           ));
    end
  endfunction

  task phase_zero_load();
    sink.set_ready_pct(100);
    drv.idle_pct = 0;
    measure_lat  = 1'b1;
    for (int unsigned v = 0; v < NumVc; v++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        pkt(v, 1 + i);
        drain("zero load");
        repeat (3) @(posedge vif.clk_i);
      end
    end
    measure_lat = 1'b0;
  endtask

  task phase_throughput();
    sink.set_ready_pct(100);
    drv.idle_pct = 0;
    measure_tput = 1'b1;
    for (int unsigned i = 0; i < 16; i++) pkt(0, 8);
    drain("throughput");
    measure_tput = 1'b0;
  endtask

  task phase_random(int unsigned npkts, int unsigned err_pct, int unsigned pkt_err_pct,
                    bit with_reset);
    ori_link_agent_pkg::ori_link_item items    [$];
    int unsigned                      reset_at;
    reset_at     = with_reset ? npkts / 2 : npkts + 1;
    drv.idle_pct = 20;
    for (int unsigned v = 0; v < NumVc; v++) sink.ready_pct[v] = 40 + $urandom_range(60);
    for (int unsigned i = 0; i < npkts; i++) begin
      items.delete();
      gen.random_packet($urandom_range(NumVc - 1), 8, err_pct, pkt_err_pct, items);
      send(items);
      // Keep a few packets queued so that the VCs interleave and the buffers fill.
      while (drv.queued() > 24) @(posedge vif.clk_i);
      if (i == reset_at) begin
        repeat ($urandom_range(20, 5)) @(posedge vif.clk_i);
        reset_cycles(3);
        cov_resets++;
      end
      if (i % 50 == 49) begin
        for (int unsigned v = 0; v < NumVc; v++) sink.ready_pct[v] = 30 + $urandom_range(70);
      end
    end
    sink.set_ready_pct(100);
    drain("random traffic", 20000);
  endtask

  task phase_directed();
    int unsigned b0;
    int unsigned b1;
    int unsigned b2;
    sink.set_ready_pct(100);
    drv.idle_pct = 0;
    // Single-bit header and payload errors: corrected and reported.
    b0           = hdr_cov(ori_pkg::ErrHdrCorr);
    b1           = pl_cov(ori_pkg::ErrPlCorr);
    for (int unsigned v = 0; v < NumVc; v++) begin
      pkt(v, 4, '{ErrKindHdr1, ErrKindPl1, ErrKindHdr1, ErrKindPl1});
      pkt(v, 1, '{ErrKindHdr1});
    end
    drain("single-bit errors");
    expect_delta("header corrected", b0, hdr_cov(ori_pkg::ErrHdrCorr), 9, 9);
    expect_delta("payload corrected", b1, pl_cov(ori_pkg::ErrPlCorr), 6, 6);
    // Uncorrectable head at ExpectHead: packet discarded to its tail, next packet delivered.
    b0 = hdr_cov(ori_pkg::ErrHdrUncorr);
    b1 = sink.rx_pkts;
    b2 = cov_disc;
    pkt(0, 5, '{ErrKindHdr2});
    pkt(0, 3);
    drain("uncorrectable head");
    expect_delta("uncorrectable head event", b0, hdr_cov(ori_pkg::ErrHdrUncorr), 1, 1);
    expect_delta("uncorrectable head, packets delivered", b1, sink.rx_pkts, 1, 1);
    expect_delta("uncorrectable head, flits discarded", b2, cov_disc, 5, 5);
    // Single-flit lost packet: the drain stops at the next good head.
    b0 = cov_from_drain;
    b1 = sink.rx_pkts;
    pkt(1, 1, '{ErrKindHdr2});
    pkt(1, 3);
    drain("single-flit lost packet");
    expect_delta("drain stopped by a head", b0, cov_from_drain, 1, 1);
    expect_delta("single-flit lost packet, packets delivered", b1, sink.rx_pkts, 1, 1);
    // Uncorrectable header mid-packet: poisoned tail with the rebuilt header, rest drained.
    b0 = cov_rebuilt;
    b1 = sink.rx_pkts;
    b2 = cov_poison_out;
    pkt(2, 6, '{ErrKindNone, ErrKindNone, ErrKindHdr2});
    pkt(2, 2);
    drain("mid-packet uncorrectable header");
    expect_delta("rebuilt tail", b0, cov_rebuilt, 1, 1);
    expect_delta("truncated packet, packets delivered", b1, sink.rx_pkts, 2, 2);
    expect_delta("truncated packet, poisoned flits", b2, cov_poison_out, 1, 1);
    // Uncorrectable payload: poison set, one event although the flit waits in the buffer.
    b0                = pl_cov(ori_pkg::ErrPlUncorr);
    sink.ready_pct[0] = 0;
    pkt(0, 3, '{ErrKindNone, ErrKindPl2});
    repeat (30) @(posedge vif.clk_i);
    sink.ready_pct[0] = 100;
    drain("uncorrectable payload");
    expect_delta("uncorrectable payload event", b0, pl_cov(ori_pkg::ErrPlUncorr), 1, 1);
    // Already poisoned: no event.
    b0 = pl_cov(ori_pkg::ErrPlUncorr);
    b1 = cov_poison_out;
    pkt(1, 3, '{ErrKindNone, ErrKindPl2}, 1'b1);
    drain("poisoned packet");
    expect_delta("poisoned packet, payload event", b0, pl_cov(ori_pkg::ErrPlUncorr), 0, 0);
    expect_delta("poisoned packet, poisoned flits", b1, cov_poison_out, 3, 3);
    // VC mismatch at a head and in the middle of a packet.
    b0 = hdr_cov(ori_pkg::ErrVcMismatch);
    b1 = cov_rebuilt;
    pkt(2, 3, '{ErrKindVcMis});
    pkt(2, 2);
    pkt(0, 4, '{ErrKindNone, ErrKindVcMis});
    pkt(0, 1);
    drain("VC mismatch");
    expect_delta("VC mismatch events", b0, hdr_cov(ori_pkg::ErrVcMismatch), 2, 2);
    expect_delta("VC mismatch, rebuilt tail", b1, cov_rebuilt, 1, 1);
    // A good head for another node: ErrRoute, the packet discarded.
    b0 = hdr_cov(ori_pkg::ErrRoute);
    b1 = sink.rx_pkts;
    pkt(1, 4, '{ErrKindWrongDst});
    pkt(1, 1, '{ErrKindWrongDst});
    pkt(1, 2);
    drain("wrong destination");
    expect_delta("route events", b0, hdr_cov(ori_pkg::ErrRoute), 2, 2);
    expect_delta("wrong destination, packets delivered", b1, sink.rx_pkts, 1, 1);
    // Flits without their head: discarded to the tail, one event with syndrome zero.
    b0 = hdr_cov(ori_pkg::ErrHdrUncorr);
    b1 = sink.rx_pkts;
    pkt(2, 4, '{ErrKindNone}, 1'b0, 1'b1);
    pkt(2, 2);
    drain("packet without head");
    expect_delta("packet without head, events", b0, hdr_cov(ori_pkg::ErrHdrUncorr), 1, 1);
    expect_delta("packet without head, packets delivered", b1, sink.rx_pkts, 1, 1);
    // Uncorrectable head while the previous packet of the VC is still in the buffer: that
    // packet leaves intact (the buffer keeps one free entry for the bad head).
    b1                = sink.rx_pkts;
    sink.ready_pct[0] = 0;
    pkt(0, c.ni_depth - 1);
    pkt(0, 4, '{ErrKindHdr2});
    pkt(0, 1);
    repeat (40) @(posedge vif.clk_i);
    sink.ready_pct[0] = 100;
    drain("uncorrectable head behind a waiting packet");
    expect_delta("behind a waiting packet, packets delivered", b1, sink.rx_pkts, 2, 2);
  endtask

  task run();
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    vif.rst_ni = 1'b1;
    vif.rst_ni <= #100ps 1'b0;
    fork
      drv.run();
      sink.run();
      monitor();
    join_none
    repeat (5) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
    phase_zero_load();
    phase_throughput();
    if (err_mode) begin
      phase_directed();
      phase_random(2000, 15, 10, 1'b1);
    end else begin
      phase_random(2000, 0, 0, 1'b1);
    end
    report();
  endtask

  function string cfg_name();
    return (c.idx == 2) ? "hub" : "edge";
  endfunction

  function void report();
    real                tput;
    ori_pkg::err_type_e kind;
    tput = (tput_flits > 0) ? real'(tput_flits) / real'(tput_last - tput_first + 1) : 0.0;
    $display("RESULT %s_latency_%s %0d cycles target <= 1", name, cfg_name(), max_lat);
    $display("RESULT %s_throughput_%s %0.3f flits/cycle target >= 1.0", name, cfg_name(), tput);
    if (lat_samples == 0 || max_lat != 1)
      fail($sformatf("zero-load ejection latency %0d", max_lat));
    if (tput < 1.0) fail($sformatf("one-VC ejection throughput %0.3f flits/cycle", tput));
    if (drv.errors != 0) fail($sformatf("link driver reported %0d errors", drv.errors));
    if (sink.framing_errors != 0) fail($sformatf("sink framing errors %0d", sink.framing_errors));
    if (cov_stall == 0) fail("no ej_ready backpressure seen");
    if (cov_full == 0) fail("no VC buffer filled to ni_depth");
    if (cov_resets == 0) fail("no reset under traffic");
    $display("%s: %0d flits taken, %0d discarded, %0d rebuilt tails, %0d drains stopped by a head,",
             name, sink.rx_flits, cov_disc, cov_rebuilt, cov_from_drain);
    $display("%s: %0d stall cycles, %0d cycles with a full buffer, %0d resets", name, cov_stall,
             cov_full, cov_resets);
    for (int unsigned k = 1; k < 8; k++) begin
      kind = ori_pkg::err_type_e'(k);
      if (cov_hdr_evt[k] + cov_pl_evt[k] > 0) begin
        $display("%s: %s events: %0d header side, %0d payload side", name, kind.name(),
                 cov_hdr_evt[k], cov_pl_evt[k]);
      end
      if (err_mode && k <= 6 && cov_hdr_evt[k] + cov_pl_evt[k] == 0) begin
        fail($sformatf("no %s event in the error test", kind.name()));
      end
    end
  endfunction

endclass
