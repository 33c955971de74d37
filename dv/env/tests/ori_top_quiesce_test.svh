// ori_top_quiesce_test: quiesce of an endpoint with bursts in flight (a corner case of the
// requirements), MI side and SI side, under random traffic from the other interfaces
// (architecture, section 9; AXI interface documents, "Quiesce"; register specification,
// "Quiesce"). Each side runs twice, once requested by the endpoint's qreq_i pin (acknowledge
// on qack_o) and once by QUIESCE_REQ through the driver (acknowledge in QUIESCE_ACK).
// MI side, manager m:
//   1. the other managers run random traffic; m sends 16-beat bursts to every SI until
//      several are accepted at its port and unanswered (the subordinates are slow), then two
//      more are queued at the manager;
//   2. quiesce requested: the two queued requests must not be accepted (fence); the
//      acknowledge must come only when every burst accepted before has been answered at the
//      manager; NI_STATUS of the MI shows request and acknowledge;
//   3. the endpoint is reset while acknowledged; the request is dropped, the acknowledge must
//      fall; the queued requests then complete and m sends again.
// SI side, subordinate s (the other managers keep sending to the other subordinates):
//   1. bursts to s from two managers, accepted by the subordinate, which answers late;
//   2. quiesce requested: requests sent after it, reads and writes, one with the ID of a burst
//      still at the subordinate, must be answered SLVERR by the SI without reaching the
//      subordinate (the scoreboard's transfer count), after the earlier ones of their ID; the
//      acknowledge must come only once the subordinate has answered everything it accepted,
//      and no request (none left in the crossing) reaches it while acknowledged;
//      NI_FENCED_CNT counts the SLVERR answers;
//   3. the endpoint is reset while acknowledged, the request dropped; traffic to s resumes,
//      including reads of what was written before the quiesce.
// The scoreboard checks that every transaction is answered exactly once, with the predicted
// response and data.
class ori_top_quiesce_test extends ori_top_base_test;

  ori_top_hooks        h;
  ori_top_traffic_vseq bg;

  function new(ori_top_cfg cfg, string name = "top_quiesce");
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.sub_lat_max = 8;
    cfg.decerr_pct  = 0;
    cfg.slverr_pct  = 0;
  endfunction

  function int unsigned ep_mask(int unsigned ep);
    return 32'(1) << ep;
  endfunction

  task request(int unsigned ep, bit by_pin);
    if (by_pin) env.ctl.qreq[ep] = 1'b1;
    else h.quiesce_request(ep_mask(ep));
  endtask

  task release_q(int unsigned ep, bit by_pin);
    if (by_pin) env.ctl.qreq[ep] = 1'b0;
    else h.quiesce_release(ep_mask(ep));
  endtask

  // Waits for the acknowledge (pin or register) to reach the level; ok = 0 at the bound.
  task wait_ack(int unsigned ep, bit by_pin, bit level, int unsigned max_cycles, output bit ok);
    int unsigned c0;
    int unsigned ack;
    bit          done;
    c0 = env.ctl.cycle;
    ok = 1'b0;
    while (env.ctl.cycle - c0 < max_cycles) begin
      if (by_pin) begin
        if (env.ctl.qack[ep] === level) begin
          ok = 1'b1;
          break;
        end
        @(posedge env.ctl.clk_noc);
      end else begin
        h.quiesce_ack(ack);
        if (ack[ep] == level) begin
          ok = 1'b1;
          break;
        end
      end
    end
  endtask

  // A request to SI s answered by the SI itself (quiesced): SLVERR, no subordinate transfer.
  function void expect_fenced(int unsigned m, int unsigned s, ori_axi_item it);
    ori_top_txn t;
    t          = env.sb.txn[m][int'(it.serial)];
    t.exp_resp = ori_pkg::AxiRespSlverr;
    t.si       = -1;
    if (it.is_write) env.sb.refmem[s].write_void(it);
  endfunction

  function int unsigned accepted(int unsigned m);
    return env.mon_mi[m].n_aw + env.mon_mi[m].n_ar;
  endfunction

  function int unsigned answered(int unsigned m);
    return env.mgr[m].n_done;
  endfunction

  task start_background(int unsigned skip_mi, int skip_si);
    bg                    = new(env);
    bg.txn_per_mi         = 100000;
    bg.mi_active[skip_mi] = 1'b0;
    if (skip_si >= 0) bg.si_allowed[skip_si] = 1'b0;
    fork
      bg.run();
    join_none
  endtask

  task stop_background();
    bg.stop = 1'b1;
    drain(400000);
  endtask

  task mi_side(int unsigned m, bit by_pin);
    int unsigned ep;
    int unsigned acc0;
    int unsigned acc_fence;
    int unsigned status;
    int unsigned fenced;
    int unsigned c0;
    bit          ok;
    string       how;
    ori_axi_item it;
    ep  = cfg.mi_ep[m];
    how = by_pin ? "qreq_i pin" : "QUIESCE_REQ register";
    start_background(m, -1);
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      env.sub[s].lat_min = 150;
      env.sub[s].lat_max = 300;
    end
    acc0 = accepted(m);
    for (int unsigned k = 0; k < 6; k++) begin
      it     = burst_to(m, k % cfg.num_si, k % 3, k % 2 == 0);
      it.len = cfg.mi_lite[m] ? 0 : 15;
      if (it.is_write) env.mgr[m].fill_beats(it, 0);
      env.send(m, it);
    end
    c0 = env.ctl.cycle;
    while (accepted(m) - acc0 < 4 && env.ctl.cycle - c0 < 20000) @(posedge env.ctl.clk_noc);
    if (answered(m) >= accepted(m)) fail($sformatf("MI %0d: no burst in flight at the quiesce", m));
    $display("%0t QUIESCE MI %0d (endpoint %0d) by %s: %0d accepted, %0d answered", $time, m, ep,
             how, accepted(m), answered(m));
    request(ep, by_pin);
    for (int unsigned k = 0; k < 2; k++) env.send(m, burst_to(m, 0, 3, k == 0));
    // The fence is in effect within a few endpoint cycles of the request.
    repeat (40) @(posedge env.ctl.clk_noc);
    acc_fence = accepted(m);
    wait_ack(ep, by_pin, 1'b1, 60000, ok);
    if (ok && !by_pin) begin
      // QUIESCE_ACK is the MI's own acknowledge; the pin follows once the crossing's R and B
      // FIFOs have emptied toward the manager.
      wait_ack(ep, 1'b1, 1'b1, 2000, ok);
      if (!ok) fail($sformatf("MI %0d: QUIESCE_ACK set but qack_o stays low", m));
    end
    if (!ok) begin
      fail($sformatf("MI %0d: no quiesce acknowledge (%s)", m, how));
    end else begin
      if (answered(m) != accepted(m)) begin
        fail($sformatf(
             "MI %0d: acknowledged with %0d of %0d accepted requests answered",
             m,
             answered(
                 m
             ),
             accepted(
                 m
             )
             ));
      end
      if (accepted(m) != acc_fence) fail($sformatf("MI %0d: request accepted while fenced", m));
      h.ni_status(cfg.mi_router[m], status, fenced);
      if ((status & 3) != 3)
        fail($sformatf("MI %0d: NI_STATUS 0x%0h while acknowledged", m, status));
      $display("%0t QUIESCE MI %0d acknowledged: %0d accepted, all answered; endpoint reset",
               $time, m, accepted(m));
      repeat (200) @(posedge env.ctl.clk_noc);
      if (accepted(m) != acc_fence)
        fail($sformatf("MI %0d: request accepted while acknowledged", m));
      env.ep_reset(ep, 30);
      if (by_pin && env.ctl.qack[ep] !== 1'b1)
        fail($sformatf("MI %0d: acknowledge lost in the endpoint reset", m));
    end
    release_q(ep, by_pin);
    wait_ack(ep, by_pin, 1'b0, 20000, ok);
    if (!ok) fail($sformatf("MI %0d: acknowledge did not fall after the release", m));
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      env.sub[s].lat_min = cfg.sub_lat_min;
      env.sub[s].lat_max = cfg.sub_lat_max;
    end
    for (int unsigned k = 0; k < 4; k++) env.send(m, burst_to(m, k % cfg.num_si, k, k % 2 == 0));
    stop_background();
    if (accepted(m) < acc_fence + 6) fail($sformatf("MI %0d: traffic did not resume", m));
    $display("%0t QUIESCE MI %0d done", $time, m);
  endtask

  task si_side(int unsigned s, bit by_pin);
    int unsigned ep;
    int unsigned m0;
    int unsigned m1;
    int unsigned status;
    int unsigned fenced0;
    int unsigned fenced1;
    int unsigned n_fenced;
    int unsigned aw0;
    int unsigned sub_hs;
    int unsigned c0;
    bit          ok;
    string       how;
    ori_axi_item it;
    ori_axi_item wr       [$];
    ep  = cfg.si_ep[s];
    how = by_pin ? "qreq_i pin" : "QUIESCE_REQ register";
    m0  = 0;
    m1  = cfg.num_mi - 1;
    h.ni_status(cfg.si_router[s], status, fenced0);
    start_background(m0, int'(s));
    env.sub[s].lat_min = 300;
    env.sub[s].lat_max = 500;
    aw0                = env.mon_si[s].n_aw + env.mon_si[s].n_ar;
    for (int unsigned k = 0; k < 4; k++) begin
      it = burst_to(k % 2 ? m1 : m0, s, k, k < 2);
      env.send(k % 2 ? m1 : m0, it);
      if (it.is_write) wr.push_back(it);
    end
    c0 = env.ctl.cycle;
    while (env.mon_si[s].n_aw + env.mon_si[s].n_ar - aw0 < 4 && env.ctl.cycle - c0 < 20000)
      @(posedge env.ctl.clk_noc);
    if (env.sb.pending_to_si(int'(s)) == 0) fail($sformatf("SI %0d: no burst in flight", s));
    $display("%0t QUIESCE SI %0d (endpoint %0d) by %s: %0d transactions open to it", $time, s, ep,
             how, env.sb.pending_to_si(int'(s)));
    request(ep, by_pin);
    repeat (40) @(posedge env.ctl.clk_noc);
    // Requests after the quiesce request: answered by the SI; one shares the ID of a burst
    // still at the subordinate and must wait for it.
    n_fenced = 0;
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned m;
      m  = k % 2 ? m1 : m0;
      it = burst_to(m, s, (k == 0) ? 0 : 8 + k, k % 2 == 0);
      env.send(m, it);
      expect_fenced(m, s, it);
      n_fenced++;
    end
    wait_ack(ep, by_pin, 1'b1, 60000, ok);
    if (!ok) begin
      fail($sformatf("SI %0d: no quiesce acknowledge (%s)", s, how));
    end else begin
      if (env.sub[s].open_transfers() != 0) begin
        fail($sformatf(
             "SI %0d: acknowledged with %0d transfers open at the subordinate",
             s,
             env.sub[s].open_transfers()
             ));
      end
      // Nothing reaches the subordinate while acknowledged, in particular no request that was
      // still in the crossing toward it at the acknowledge.
      sub_hs = env.mon_si[s].n_aw + env.mon_si[s].n_w + env.mon_si[s].n_ar;
      $display("%0t QUIESCE SI %0d acknowledged; requests while quiesced; endpoint reset", $time,
               s);
      for (int unsigned k = 0; k < 4; k++) begin
        int unsigned m;
        m  = k % 2 ? m0 : m1;
        it = burst_to(m, s, 12 + k, k < 2);
        env.send(m, it);
        expect_fenced(m, s, it);
        n_fenced++;
      end
      repeat (200) @(posedge env.ctl.clk_noc);
      if (env.mon_si[s].n_aw + env.mon_si[s].n_w + env.mon_si[s].n_ar != sub_hs)
        fail($sformatf("SI %0d: request handshake at the subordinate while acknowledged", s));
      env.ep_reset(ep, 30);
      repeat (2000) @(posedge env.ctl.clk_noc);
      h.ni_status(cfg.si_router[s], status, fenced1);
      if ((status & 3) != 3)
        fail($sformatf("SI %0d: NI_STATUS 0x%0h while acknowledged", s, status));
    end
    release_q(ep, by_pin);
    wait_ack(ep, by_pin, 1'b0, 20000, ok);
    if (!ok) fail($sformatf("SI %0d: acknowledge did not fall after the release", s));
    env.sub[s].lat_min = cfg.sub_lat_min;
    env.sub[s].lat_max = cfg.sub_lat_max;
    stop_background();
    h.ni_status(cfg.si_router[s], status, fenced1);
    if (fenced1 - fenced0 != n_fenced) begin
      fail($sformatf(
           "SI %0d: NI_FENCED_CNT rose by %0d, %0d requests were answered while quiesced",
           s,
           fenced1 - fenced0,
           n_fenced
           ));
    end
    // Traffic to s again, reads of the bursts written before the quiesce included.
    foreach (wr[k]) begin
      it          = new();
      it.is_write = 1'b0;
      it.id       = wr[k].id;
      it.addr     = wr[k].addr;
      it.len      = wr[k].len;
      it.size     = wr[k].size;
      it.burst    = wr[k].burst;
      env.send(k % 2 ? m1 : m0, it);
    end
    start_background(m0, -1);
    repeat (3000) @(posedge env.ctl.clk_noc);
    stop_background();
    $display("%0t QUIESCE SI %0d done: %0d requests answered SLVERR while quiesced", $time, s,
             n_fenced);
  endtask

  virtual task body();
    int m;
    int s;
    h = new(env);
    if (cfg.model_cfg == 2) begin
      m = cfg.mi_of_router(1);
      s = cfg.si_of_router(6);
    end else begin
      m = cfg.mi_of_router(2);
      s = cfg.si_of_router(9);
    end
    mi_side(m, 1'b1);
    mi_side(m, 1'b0);
    si_side(s, 1'b1);
    si_side(s, 1'b0);
    errors += h.errors;
  endtask

endclass
