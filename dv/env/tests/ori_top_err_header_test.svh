// ori_top_err_header_test: uncorrectable headers (top_err_header_edge, top_err_header_hub),
// while the other managers run random traffic to the SIs the test does not use. Every flip is
// armed through the driver at the injection site before the replay buffer (INJ_CTRL[4];
// reliability document): with the link layer (edge fabric) the flit enters the link damaged,
// the sender marks it and the receiving port takes the error path below (link document,
// "Errors that enter the link"), with no link event, retry or replay (the error scoreboard
// asks the model's link pair and reads every link counter at the end); without it (hub) the
// site is the output link register, with the same events.
//   A: a next-flit double-bit header flip armed on VC2 at the NI injection port of MI m;
//      read R1 then read R2 of another ID from m to SI s. R1's AR head is discarded at router
//      m's Local input and drained to its tail, so R2's AR right behind it is the next
//      packet processed: R2 completes OKAY with its data; R1 is lost and answered as the
//      AXI interface specification says (SLVERR, by the MI timeout); the capture at router m
//      (log port 0, VC2, header syndrome of the mask, IDs as received) is the prediction.
//   B, the corner case "an uncorrectable header while the same input's previous packet is
//      still leaving": the subordinate of SI s2 withholds WREADY and manager m2 sends 16-beat
//      writes to it until a previous packet sits in router m2's Local input VC1 buffer (VC
//      occupancy probe); then a double-bit header flip is armed on VC1 at m2's NI injection
//      port and a single-beat write P2 and a 2-beat write P3 follow. P2's W head is discarded
//      at that input while the previous packet's flits are still in its buffer; WREADY is
//      released. Every write but P2 completes OKAY with its data (the previous packet intact,
//      P3 behind the drained P2 processed); P2 is answered SLVERR (its W packet lost).
// Both: the error counted once at the receiving port and nowhere else; the transactions of
// the random traffic untouched.
// Timeouts, set through the driver: TIMEOUT_LIMIT 1024 ticks of TIMEOUT_PRESCALE + 1 = 16 NoC
// cycles (16,384 cycles, for R1 of A) and SI_TIMEOUT_LIMIT 960 ticks (15,360 cycles), below
// TIMEOUT_LIMIT and above the time for which B withholds WREADY, as the integration guide
// requires of both limits. B waits for the interrupt service of A to end first, so that its
// injection arm is not queued behind it, measures the time WREADY is withheld and fails when
// it is not below SI_TIMEOUT_LIMIT: the subordinate of s2 makes no write progress in that
// time, so by the subordinate interface document ("Subordinate time-out and fence") its SI
// takes it for hung at the limit, answers B's writes SLVERR and fences, and OKAY is no longer
// the expectation. After B the SI of s2 must not be fenced and must count no sub_timeout.
// +top_si_limit=N sets another SI_TIMEOUT_LIMIT and skips the stall check; a limit below the
// stall reproduces the fence.
class ori_top_err_header_test extends ori_top_base_test;

  localparam int unsigned MiLimit = 1024;  // ticks
  localparam int unsigned Prescale = 15;  // a tick every 16 NoC cycles
  localparam int unsigned SiLimit = 960;  // ticks
  localparam int unsigned FillMax = 8;  // B: 16-beat writes sent at most to fill the buffer
  localparam int unsigned FillWait = 600;  // B: NoC cycles after each of them
  localparam int unsigned ArmWait = 800;  // B: NoC cycles from the arm to the WREADY release
  localparam int unsigned EvtSubTimeout = 7;  // ni_evt_t bit as counted in NI_EVT_CNT

  int unsigned si_limit;  // SI_TIMEOUT_LIMIT as set
  bit          si_limit_given;  // from +top_si_limit

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  function int unsigned axi4_si(int unsigned r);
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (!cfg.si_lite[s] && cfg.si_router[s] >= r) return s;
    end
    return 0;
  endfunction

  task case_a(int unsigned m, int unsigned s);
    ori_axi_item r1;
    ori_axi_item r2;
    ori_top_inj  x;
    int          v;
    x = env.esb.make(cfg.mi_router[m], 5, 2, 1'b1, 1'b1, env.esb.rand_mask(cfg.flit.hdr_cw_w, 1'b1),
                     1'b1);
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    r1 = incr_to(m, s, 3, 1'b0, 3);
    r2 = incr_to(m, s, 4, 1'b0, 3);
    env.send(m, r1);
    env.send(m, r2);
    wait_done(r2, 100000);
    wait_done(r1, 200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) fail("A: the injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    if (r2.resp.size() == 0 || r2.resp[0] != ori_pkg::AxiRespOkay) fail("A: R2 not OKAY");
    if (r1.resp.size() == 0 || r1.resp[0] != ori_pkg::AxiRespSlverr) fail("A: R1 not SLVERR");
    wait_captured(x);
    if (!x.captured) fail("A: the capture read by the interrupt service is not the prediction");
    $display("%0t HEADER A: %s; R1 %s, R2 %s", $time, x.sprint(), r1.sprint(), r2.sprint());
  endtask

  task case_b(int unsigned m2, int unsigned s2);
    ori_axi_item wr          [$];
    ori_axi_item p2;
    ori_axi_item p3;
    ori_top_inj  x;
    int          v;
    int unsigned mr;
    int unsigned lvl;
    int unsigned w0;
    int unsigned stall_ticks;
    env.irq.settle(40000);
    mr                      = cfg.mi_router[m2];
    env.sub[s2].w_ready_pct = 0;
    w0                      = env.ctl.cycle;
    $display("%0t HEADER B: WREADY of SI %0d (router %0d) withheld from NoC cycle %0d", $time, s2,
             cfg.si_router[s2], w0);
    lvl = 0;
    for (int unsigned n = 0; n < FillMax && lvl == 0; n++) begin
      wr.push_back(incr_to(m2, s2, n % 4, 1'b1, 15, (n / 4) * 128));
      env.send(m2, wr[$]);
      repeat (FillWait) @(posedge env.ctl.clk_noc);
      lvl = env.cov.level(mr, 0, 1);
    end
    if (lvl == 0) fail("B: no previous packet in the input buffer");
    x = env.esb.make(mr, 5, 1, 1'b1, 1'b1, env.esb.rand_mask(cfg.flit.hdr_cw_w, 1'b1), 1'b1);
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    p2 = incr_to(m2, s2, 5, 1'b1, 0);
    p3 = incr_to(m2, s2, 6, 1'b1, 1);
    env.send(m2, p2);
    env.send(m2, p3);
    repeat (ArmWait) @(posedge env.ctl.clk_noc);
    $display("%0t HEADER B: previous packet %0d flits in router %0d Local VC1 buffer at arm, %s",
             $time, lvl, mr, $sformatf("after %0d 16-beat writes", wr.size()));
    $display("%0t HEADER B: level now %0d", $time, env.cov.level(mr, 0, 1));
    env.sub[s2].w_ready_pct = 100;
    // Ticks that may end without write progress at s2's SI: every one while WREADY was low.
    stall_ticks             = (env.ctl.cycle - w0) / (Prescale + 1) + 1;
    $display("%0t HEADER B: WREADY released in NoC cycle %0d, %0d ticks after it was withheld",
             $time, env.ctl.cycle, stall_ticks);
    if (!si_limit_given && stall_ticks >= si_limit) begin
      fail($sformatf(
           "B: WREADY withheld for %0d ticks, not below SI_TIMEOUT_LIMIT %0d", stall_ticks, si_limit
           ));
    end
    wait_done(p3, 200000);
    wait_done(p2, 200000);
    foreach (wr[i]) wait_done(wr[i], 200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) fail("B: the injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    foreach (wr[i]) begin
      if (wr[i].resp.size() != 1 || wr[i].resp[0] != ori_pkg::AxiRespOkay)
        fail($sformatf("B: previous write %s not OKAY", wr[i].sprint()));
    end
    if (p3.resp.size() != 1 || p3.resp[0] != ori_pkg::AxiRespOkay) fail("B: P3 not OKAY");
    if (p2.resp.size() != 1 || p2.resp[0] != ori_pkg::AxiRespSlverr) fail("B: P2 not SLVERR");
    wait_captured(x);
    if (!x.captured) fail("B: the capture read by the interrupt service is not the prediction");
    $display("%0t HEADER B: %s; P2 %s", $time, x.sprint(), p2.sprint());
    si_not_fenced(s2);
  endtask

  // The SI of s was never fenced: NI_STATUS.fenced clear, NI_EVT_CNT sub_timeout 0.
  task si_not_fenced(int unsigned s);
    ori_top_hooks hooks;
    int unsigned  st;
    int unsigned  fenced_cnt;
    int           v;
    hooks = new(env);
    hooks.ni_status(cfg.si_router[s], st, fenced_cnt);
    env.drv.ni_evt_count(cfg.si_router[s], EvtSubTimeout, v);
    if ((st & 4) != 0 || v != 0) begin
      fail($sformatf(
           "B: SI %0d (router %0d) NI_STATUS 0x%0h, sub_timeout count %0d, %s",
           s,
           cfg.si_router[s],
           st,
           v,
           "expected not fenced and 0"
           ));
    end
    errors += hooks.errors;
  endtask

  virtual task body();
    ori_top_traffic_vseq vseq;
    int unsigned         m;
    int unsigned         s;
    int unsigned         m2;
    int unsigned         s2;
    si_limit       = SiLimit;
    si_limit_given = $value$plusargs("top_si_limit=%d", si_limit);
    if (si_limit_given) $display("HEADER SI_TIMEOUT_LIMIT %0d ticks from +top_si_limit", si_limit);
    if (SiLimit >= MiLimit)
      fail($sformatf("SI limit %0d not below MI limit %0d", SiLimit, MiLimit));
    env.drv.timeout_set(MiLimit, Prescale, si_limit);
    env.esb.expect_timeouts();
    m                   = 0;
    s                   = axi4_si(cfg.num_routers / 2);
    m2                  = (cfg.num_mi > 4) ? cfg.mi_of_router(4) : 0;
    s2                  = (cfg.num_mi > 4) ? cfg.si_of_router(8) : s;
    // Background traffic: every other MI to every SI but s and s2
    vseq                = new(env);
    vseq.txn_per_mi     = 60;
    vseq.mi_active[m]   = 1'b0;
    vseq.mi_active[m2]  = 1'b0;
    vseq.si_allowed[s]  = 1'b0;
    vseq.si_allowed[s2] = 1'b0;
    fork
      vseq.run();
      begin
        case_a(m, s);
        case_b(m2, s2);
      end
    join
    drain(200000);
  endtask

endclass
