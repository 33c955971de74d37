// ori_si_pairing_test: W-to-AW pairing by {source, slot} with the epoch as proof (AXI
// subordinate interface specification, "Writes: pending-write store and W pairing"), events
// counted per case:
//   lost W packet: the next write of the source, its W packet presented after its AW was
//     taken, finds its own AW behind the lost one's: the lost one is issued with WSTRB 0 beats
//     and answered SLVERR (one poison_rsp), the next one pairs (rule 7);
//   lost W packet, the next W packet ahead of its AW: by rule 12 that W packet is drained as if
//     its AW were lost (one discard) and nothing is issued; the source's next write then fills
//     both (rule 7 twice: WSTRB 0 beats, B SLVERR, two poison_rsp) and pairs;
//   lost AW: its W packet is drained (one discard) once a later AW of the source arrives,
//     before or after that W reaches the front (rules 12, 14);
//   W whose AW never comes: drained once held for the subordinate timeout limit, not before
//     (rule 13);
//   slot reused while its stale AW is stored: an AW whose W packet was lost stays in the store;
//     its MI times out and reuses the slot with the next epoch: the new AW replaces the stale
//     entry (one discard), the stale AW never reaches the subordinate, the new write pairs;
//     also with the new W packet ahead of its AW (the stale entry retired by the newer W,
//     rule 9);
//   stale W: a W packet whose AW was lost waits at the front; its MI reuses the slot: the
//     new AW (next epoch) makes the waiting W stale, it is drained (one discard, rule 10), the
//     new write pairs;
//   mix: 240 writes from every source with random W and AW losses, each W packet presented
//     after its AW was taken.
class ori_si_pairing_test extends ori_si_test;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  // The MI times t out: it expects no answer from the SI any more, and its slot is reused with
  // the next epoch.
  function void mi_timeout(ori_si_txn t);
    int        kk;
    ori_si_txn keep[$];
    kk = ori_si_scoreboard::key(t.src, t.tag);
    if (t.is_write && sb.wr_exp.exists(kk)) begin
      foreach (sb.wr_exp[kk][i]) if (sb.wr_exp[kk][i] != t) keep.push_back(sb.wr_exp[kk][i]);
      sb.wr_exp[kk] = keep;
    end
    if (!(t.aw_poison || t.aw_lost) && sb.os.exists(t.src)) sb.os[t.src]--;
    sb.free_slot(t.src, t.slot, 1'b1);
  endfunction

  task stale_aw(int unsigned src, bit w_first, int unsigned i);
    ori_si_txn   a;
    ori_si_txn   b;
    int unsigned p0;
    int unsigned x0;
    p0       = tvif.n_poison;
    x0       = tvif.n_discard;
    a        = gen(src, 1'b1, ((i + 24) << 4) | 1);
    a.w_lost = 1'b1;
    send(a);
    repeat (200) @(posedge nvif.clk_i);
    mi_timeout(a);
    b = gen(src, 1'b1, ((i + 24) << 4) | 2);
    if (w_first) drv.hold[ori_pkg::MsgReq] = 1'b1;
    send(b);
    if (b.slot != a.slot || b.epoch != a.epoch + 4'd1) begin
      sb.fail($sformatf("bench: %s did not reuse the slot of %s", b.sprint(), a.sprint()));
    end
    if (w_first) begin
      repeat (200) @(posedge nvif.clk_i);
      drv.hold[ori_pkg::MsgReq] = 1'b0;
    end
    quiesce($sformatf("stale AW %0d", i));
    expect_events($sformatf("stale AW %0d", i), p0, x0, 0, 1);
  endtask

  task stale_w(int unsigned src, int unsigned i);
    ori_si_txn   a;
    ori_si_txn   b;
    int unsigned p0;
    int unsigned x0;
    p0        = tvif.n_poison;
    x0        = tvif.n_discard;
    a         = gen(src, 1'b1, ((i + 28) << 4) | 1);
    a.aw_lost = 1'b1;
    send(a);
    repeat (200) @(posedge nvif.clk_i);
    mi_timeout(a);
    b = gen(src, 1'b1, ((i + 28) << 4) | 2);
    send(b);
    quiesce($sformatf("stale W %0d", i));
    expect_events($sformatf("stale W %0d", i), p0, x0, 0, 1);
  endtask

  virtual task run_mode(string mode);
    ori_si_txn   a;
    ori_si_txn   b;
    int unsigned p0;
    int unsigned x0;
    int unsigned src;
    int unsigned t0;
    int unsigned waited;
    int unsigned n_wl;
    int unsigned n_al;
    int unsigned period;
    int unsigned limit;
    set_backpressure(100);
    sub.lat_min = 0;
    sub.lat_max = 4;
    // W packet lost, the next W packet behind its AW.
    aw_first    = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      src      = srcs[i%srcs.size()];
      p0       = tvif.n_poison;
      x0       = tvif.n_discard;
      a        = gen(src, 1'b1, (i << 4) | 1);
      a.w_lost = 1'b1;
      send(a);
      if (i == 3) begin
        b        = gen(src, 1'b1, (i << 4) | 2);
        b.w_lost = 1'b1;
        send(b);
      end
      b = gen(src, 1'b1, (i << 4) | 3);
      send(b);
      quiesce($sformatf("W packet lost %0d", i));
      expect_events("W packet lost", p0, x0, (i == 3) ? 2 : 1, 0);
    end
    aw_first = 1'b0;
    // W packet lost, the next W packet ahead of its AW (VC2 held): rule 12 drains that W as
    // if its AW were lost; the write after it fills both (rule 7 twice), then pairs.
    for (int unsigned i = 0; i < 2; i++) begin
      ori_si_txn c;
      src      = srcs[(i+4)%srcs.size()];
      p0       = tvif.n_poison;
      x0       = tvif.n_discard;
      a        = gen(src, 1'b1, ((i + 4) << 4) | 1);
      a.w_lost = 1'b1;
      send(a);
      repeat (50) @(posedge nvif.clk_i);
      drv.hold[ori_pkg::MsgReq] = 1'b1;
      b                         = gen(src, 1'b1, ((i + 4) << 4) | 2);
      send(b);
      repeat (100) @(posedge nvif.clk_i);
      drv.hold[ori_pkg::MsgReq] = 1'b0;
      repeat (100) @(posedge nvif.clk_i);
      expect_events($sformatf("W lost, next W ahead %0d", i), p0, x0, 0, 1);
      // b's W packet was drained: the SI fills it like a lost one.
      b.w_lost = 1'b1;
      aw_first = 1'b1;
      c        = gen(src, 1'b1, ((i + 4) << 4) | 3);
      send(c);
      aw_first = 1'b0;
      quiesce($sformatf("W lost, next W ahead %0d", i));
      expect_events($sformatf("W lost, next W ahead %0d, filled", i), p0, x0, 2, 1);
    end
    // AW packet lost, the next AW before or after that W reaches the front.
    for (int unsigned i = 0; i < 4; i++) begin
      src       = srcs[i%srcs.size()];
      p0        = tvif.n_poison;
      x0        = tvif.n_discard;
      a         = gen(src, 1'b1, ((i + 8) << 4) | 1);
      a.aw_lost = 1'b1;
      if (i % 2 == 1) drv.hold[ori_pkg::MsgReq] = 1'b1;
      send(a);
      b = gen(src, 1'b1, ((i + 8) << 4) | 2);
      send(b);
      if (i % 2 == 1) begin
        repeat (100) @(posedge nvif.clk_i);
        drv.hold[ori_pkg::MsgReq] = 1'b0;
      end
      quiesce($sformatf("AW packet lost %0d", i));
      expect_events("AW packet lost", p0, x0, 0, 1);
    end
    // A W packet whose AW never comes: drained after the subordinate timeout limit.
    period                 = 4;
    limit                  = 10;
    tvif.prescale          = period - 1;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(limit);
    for (int unsigned i = 0; i < 2; i++) begin
      src       = srcs[i%srcs.size()];
      p0        = tvif.n_poison;
      x0        = tvif.n_discard;
      a         = gen(src, 1'b1, ((i + 16) << 4) | 1);
      a.aw_lost = 1'b1;
      send(a);
      t0     = nvif.cycle;
      waited = 0;
      while (drv.q[ori_pkg::MsgWdata].size() != 0 && waited < 5000) begin
        @(posedge nvif.clk_i);
        waited++;
      end
      $display("held W packet drained %0d cycles after it was queued (limit %0d ticks of %0d)",
               nvif.cycle - t0, limit, period);
      if (nvif.cycle - t0 < (limit - 1) * period || nvif.cycle - t0 > (limit + 1) * period + 40)
      begin
        sb.fail($sformatf(
                "held W packet drained after %0d cycles, window %0d .. %0d",
                nvif.cycle - t0,
                (limit - 1) * period,
                (limit + 1) * period + 40
                ));
      end
      b = gen(src, 1'b1, ((i + 16) << 4) | 2);
      send(b);
      quiesce($sformatf("held W packet %0d", i));
      expect_events("held W packet", p0, x0, 0, 1);
    end
    tvif.prescale          = 63;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(512);
    // Slot reuse with a stale AW stored, and a stale W waiting.
    for (int unsigned i = 0; i < 4; i++) stale_aw(srcs[i%srcs.size()], i[0], i);
    for (int unsigned i = 0; i < 2; i++) stale_w(srcs[i%srcs.size()], i);
    // A mix of both losses among writes from every source (limit 10 ticks of 8 cycles).
    tvif.prescale          = 7;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(10);
    p0                     = tvif.n_poison;
    x0                     = tvif.n_discard;
    aw_first               = 1'b1;
    n_wl                   = 0;
    n_al                   = 0;
    for (int unsigned i = 0; i < 240; i++) begin
      a = gen(srcs[$urandom_range(srcs.size()-1)], 1'b1, ((i % 200) << 4) | (i % 13));
      if (i < 220 && $urandom_range(99) < 10) begin
        a.w_lost = 1'b1;
        n_wl++;
      end else if (i < 220 && $urandom_range(99) < 10) begin
        a.aw_lost = 1'b1;
        n_al++;
      end
      send(a);
    end
    foreach (srcs[k]) send(gen(srcs[k], 1'b1, (k << 4) | 14));
    quiesce("pairing mix");
    aw_first = 1'b0;
    expect_events("pairing mix", p0, x0, n_wl, n_al);
    $display("pairing mix: %0d W packets and %0d AW packets lost", n_wl, n_al);
    tvif.prescale          = 63;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(512);
  endtask

endclass
