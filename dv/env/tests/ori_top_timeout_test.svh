// ori_top_timeout_test: MI timeout at the top level (top_timeout_edge, top_timeout_hub), from
// the AXI network interface specification ("Timeout", "Response identification", "Timeout
// unit", "Request path") and the network document ("ori_ni_flit_port").
// Setup through the driver: TIMEOUT_LIMIT 500 ticks, TIMEOUT_PRESCALE 0 (a tick every NoC
// cycle) and SI_TIMEOUT_LIMIT 0 (the SI's subordinate timeout off). The SI's timeout is off
// because the MI's is under test: with the SI's limit below the MI's, as the integration guide
// requires, a subordinate slower than the MI's limit is fenced by its SI first, which answers
// it and every later request itself, so no MI timeout can meet a subordinate's response; with
// the SI's reset limit (512 ticks, above this test's 500) the SI fences in step 1 and answers
// every read of step 2 at once.
//   1. Stalling subordinate: the subordinate of SI s answers after 600 endpoint cycles (750
//      NoC cycles, after the limit); a read and a write of MI m to it are answered SLVERR by
//      the MI (the read with len + 1 beats and RLAST), the timeout interrupt is taken and
//      serviced (a record of m's router with the timeout flag), and the subordinate's late
//      responses never reach the manager. NI_EVT_CNT of m's router: 2 timeouts, 2 late
//      drops; the SI is not fenced and counts no sub_timeout.
//   2. The corner case "a timeout in the cycle its late response arrives": single-beat reads
//      of m to s, one at a time, with the subordinate's latency stepped across the boundary
//      (16 endpoint cycles at a time up to the first timeout, then one endpoint cycle, 1.25
//      NoC cycles, at a time around it). The probes give, per read, the cycle its AR head
//      leaves m's endpoint (inj), the cycle its R head reaches m's endpoint (arr) and the
//      timeout pulses. Expected, from the documents: the MI issues the AR 3 cycles before its
//      head is on the link (issue t, flit port t + 1, link t + 3); its count is cleared at
//      issue and reaches the limit in t + limit + 1, the expiry is registered and taken one
//      cycle later, so the timeout pulses in texp = inj + limit - 1; the R head is at the
//      front of VC0 one cycle after it arrives, and a slot whose tag has a head at the front
//      is not answered by the timeout, so the read ends OKAY with its data when arr < texp
//      and by the timeout (SLVERR, its response dropped) when arr >= texp. One cycle of
//      tolerance (Tol) on either side stands for the reading of these latencies; outside it
//      the outcome is required. Per read: exactly one answer (a second one fails the manager
//      agent), one R head at m, a timeout pulse within Tol of texp exactly when the read
//      timed out, NI_EVT_CNT timeout and late_drop each up by one exactly then. Over the
//      sweep: both outcomes, every OKAY read's round trip (arr - inj) below every timed-out
//      read's, a timed-out read whose response arrived within one cycle of its timeout pulse
//      and an OKAY read whose response arrived within two cycles of texp. The coverage
//      point to_late (a timeout within 3 cycles of a VC0 head) is printed with the others.
class ori_top_timeout_test extends ori_top_base_test;

  localparam int unsigned MiLimit = 500;  // ticks
  localparam int unsigned Prescale = 0;  // a tick every NoC cycle
  localparam int unsigned SiLimitOff = 0;
  localparam int unsigned IssueToLink = 3;  // issue t, link word t + 3
  localparam int unsigned IssueToPulse = MiLimit + 2;  // limit reached t + limit + 1, taken + 1
  localparam int unsigned Tol = 1;
  localparam int unsigned EvtLateDrop = 4;  // ni_evt_t bits as counted in NI_EVT_CNT
  localparam int unsigned EvtTimeout = 5;
  localparam int unsigned EvtSubTimeout = 7;

  // Per read of the sweep
  int unsigned n_ok;
  int unsigned n_to;
  int unsigned max_rtt_ok;
  int unsigned min_rtt_to;
  int unsigned near_to;  // timed out, response within 1 cycle of the timeout pulse
  int unsigned near_ok;  // OKAY, response within 2 cycles of texp
  int          cnt_to;  // NI_EVT_CNT of m's router as last read
  int          cnt_late;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  virtual task body();
    ori_top_hooks hooks;
    int unsigned  m;
    int unsigned  s;
    int unsigned  mr;
    int unsigned  sr;
    ori_axi_item  rd;
    ori_axi_item  wr;
    int           v;
    int unsigned  st;
    int unsigned  fenced_cnt;
    int unsigned  lat;
    int unsigned  first_to;
    bit           found;
    bit           to;
    m     = 0;
    s     = cfg.num_si - 1;
    mr    = cfg.mi_router[m];
    sr    = cfg.si_router[s];
    hooks = new(env);
    env.esb.expect_timeouts();
    env.drv.timeout_set(MiLimit, Prescale, SiLimitOff);
    // 1. Stalling subordinate
    env.sub[s].lat_min = 600;
    env.sub[s].lat_max = 600;
    rd                 = incr_to(m, s, 1, 1'b0, 3);
    wr                 = incr_to(m, s, 2, 1'b1, 3);
    env.send(m, rd);
    env.sb.force_timeout(m, rd.serial);
    env.send(m, wr);
    env.sb.force_timeout(m, wr.serial);
    wait_done(rd, 20000);
    wait_done(wr, 20000);
    repeat (6000) @(posedge env.ctl.clk_noc);
    if (env.irq.n_timeout == 0) fail("no timeout interrupt taken");
    found = 1'b0;
    foreach (env.esb.recs[i])
      if (env.esb.recs[i].router == mr && env.esb.recs[i].status[3]) found = 1;
    if (!found) fail($sformatf("no record of router %0d with the timeout flag", mr));
    env.drv.ni_evt_count(mr, EvtTimeout, cnt_to);
    if (cnt_to != 2)
      fail($sformatf("NI_EVT_CNT timeout of router %0d reads %0d, expected 2", mr, cnt_to));
    env.drv.ni_evt_count(mr, EvtLateDrop, cnt_late);
    if (cnt_late != 2) begin
      fail($sformatf("NI_EVT_CNT late_drop of router %0d reads %0d, expected 2", mr, cnt_late));
    end
    hooks.ni_status(sr, st, fenced_cnt);
    if ((st & 4) != 0) fail($sformatf("SI at router %0d fenced with its timeout off", sr));
    env.drv.ni_evt_count(sr, EvtSubTimeout, v);
    if (v != 0)
      fail($sformatf("NI_EVT_CNT sub_timeout of router %0d reads %0d, expected 0", sr, v));
    // 2. Sweep across the boundary
    first_to   = 0;
    n_ok       = 0;
    n_to       = 0;
    max_rtt_ok = 0;
    min_rtt_to = '1;
    near_to    = 0;
    near_ok    = 0;
    for (lat = 250; lat < 520 && first_to == 0; lat += 16) begin
      sweep_one(m, s, lat, 1'b0, to);
      if (to) first_to = lat;
    end
    if (first_to == 0) fail("no read timed out in the coarse sweep");
    if (first_to != 0) begin
      for (lat = first_to - 24; lat <= first_to + 4; lat++) begin
        sweep_one(m, s, lat, 1'b1, to);
        if (to) n_to++;
        else n_ok++;
      end
    end
    $display("%0t TIMEOUT sweep: first timeout at latency %0d; fine sweep %0d OKAY, %0d %s", $time,
             first_to, n_ok, n_to, "timed out");
    $display("%0t TIMEOUT sweep: round trip OKAY up to %0d, timed out from %0d; %0d %s %0d %s",
             $time, max_rtt_ok, min_rtt_to, near_to, "timeouts within 1 cycle of their response,",
             near_ok, "OKAY reads within 2 cycles of the expected timeout");
    if (n_ok == 0 || n_to == 0) fail("the fine sweep did not cross the boundary");
    if (n_ok > 0 && n_to > 0 && max_rtt_ok >= min_rtt_to) begin
      fail($sformatf(
           "a read with round trip %0d ended OKAY, one with %0d timed out", max_rtt_ok, min_rtt_to
           ));
    end
    if (near_to == 0) fail("no timeout within 1 cycle of its response's arrival");
    if (near_ok == 0) fail("no OKAY read whose response arrived within 2 cycles of its timeout");
    hooks.ni_status(sr, st, fenced_cnt);
    if ((st & 4) != 0) fail($sformatf("SI at router %0d fenced with its timeout off", sr));
    if (hooks.errors != 0) errors += hooks.errors;
    env.sub[s].lat_min = 0;
    env.sub[s].lat_max = 0;
  endtask

  function automatic bit timed_out(ori_axi_item it);
    foreach (it.resp[k]) if (it.resp[k] != ori_pkg::AxiRespSlverr) return 1'b0;
    return it.resp.size() > 0;
  endfunction

  // Probe counts and cycles of endpoint e (0 before the first event).
  function automatic int unsigned vc0_heads(int unsigned e);
    return env.cov.n_vc0_heads.exists(e) ? env.cov.n_vc0_heads[e] : 0;
  endfunction

  function automatic int unsigned timeout_pulses(int unsigned e);
    return env.cov.n_timeout_pulses.exists(e) ? env.cov.n_timeout_pulses[e] : 0;
  endfunction

  function automatic int unsigned ar_heads_out(int unsigned e);
    if (!env.cov.n_inj_heads.exists(e) || !env.cov.n_inj_heads[e].exists(2)) return 0;
    return env.cov.n_inj_heads[e][2];
  endfunction

  // One read of m to s with subordinate latency lat (endpoint cycles); to = 1 when it timed
  // out. Checks the read against the documents' timing (see the header); fine = 1 adds it to
  // the sweep's statistics.
  task automatic sweep_one(int unsigned m, int unsigned s, int unsigned lat, bit fine,
                           output bit to);
    ori_axi_item rd;
    int unsigned em;
    int unsigned ars0;
    int unsigned heads0;
    int unsigned pulses0;
    int unsigned inj;
    int unsigned arr;
    int unsigned texp;
    int unsigned pulse;
    int unsigned rtt;
    int unsigned n;
    int          c_to;
    int          c_late;
    bit          pulsed;
    string       what;
    em                 = cfg.mi_ep[m];
    heads0             = vc0_heads(em);
    pulses0            = timeout_pulses(em);
    ars0               = ar_heads_out(em);
    env.sub[s].lat_min = lat;
    env.sub[s].lat_max = lat;
    rd                 = incr_to(m, s, 5, 1'b0, 0, (lat % 64) * 8);
    env.send(m, rd);
    env.sb.allow_timeout(m, rd.serial);
    wait_done(rd, 20000);
    to = timed_out(rd);
    // The subordinate's response reaches m in either case (the SI's timeout is off); a late
    // one is dropped there. Wait for its head, then for the drop to be counted.
    n  = 0;
    while (vc0_heads(
        em
    ) == heads0 && n < 20000) begin
      @(posedge env.ctl.clk_noc);
      n++;
    end
    repeat (200) @(posedge env.ctl.clk_noc);
    what = $sformatf("latency %0d, %s", lat, rd.sprint());
    if (vc0_heads(em) != heads0 + 1) begin
      fail($sformatf("%s: %0d R heads reached MI %0d, expected 1", what, vc0_heads(em) - heads0, m
           ));
      return;
    end
    if (ar_heads_out(em) != ars0 + 1) begin
      fail($sformatf("%s: %0d AR heads left MI %0d, expected 1", what, ar_heads_out(em) - ars0, m));
      return;
    end
    inj    = env.cov.last_inj_head[em][2];
    arr    = env.cov.last_vc0_head[em];
    texp   = inj - IssueToLink + IssueToPulse;
    rtt    = arr - inj;
    pulsed = timeout_pulses(em) != pulses0;
    pulse  = pulsed ? env.cov.last_timeout[em] : 0;
    if (timeout_pulses(em) > pulses0 + 1) begin
      fail($sformatf("%s: %0d timeout pulses", what, timeout_pulses(em) - pulses0));
    end
    // Event counters: timeout and late_drop each up by one exactly when the read timed out.
    env.drv.ni_evt_count(cfg.mi_router[m], EvtTimeout, c_to);
    env.drv.ni_evt_count(cfg.mi_router[m], EvtLateDrop, c_late);
    if (c_to != cnt_to + int'(to) || c_late != cnt_late + int'(to)) begin
      fail($sformatf(
           "%s (%s): NI_EVT_CNT timeout %0d -> %0d, late_drop %0d -> %0d",
           what,
           to ? "timed out" : "OKAY",
           cnt_to,
           c_to,
           cnt_late,
           c_late
           ));
    end
    cnt_to   = c_to;
    cnt_late = c_late;
    if (to != pulsed) begin
      fail($sformatf("%s: %s with %0d timeout pulses", what, to ? "SLVERR" : "OKAY", int'(pulsed)));
    end
    if (pulsed && (pulse + Tol < texp || pulse > texp + Tol)) begin
      fail($sformatf(
           "%s: timeout pulse in cycle %0d, expected %0d (AR head left in %0d)",
           what,
           pulse,
           texp,
           inj
           ));
    end
    // The outcome from the arrival: OKAY when the head was at the front of VC0 before the
    // expiry was taken, the timeout when it was not; either within Tol of the boundary.
    if (!to && arr >= texp + Tol) begin
      fail($sformatf(
           "%s: OKAY with its response arriving in %0d, timeout expected in %0d", what, arr, texp));
    end
    if (to && arr + 1 + Tol <= texp) begin
      fail($sformatf("%s: timed out with its response arriving in %0d, before %0d", what, arr, texp
           ));
    end
    if (fine) begin
      $display("%0t TIMEOUT %s: AR head out %0d, R head in %0d, expected timeout %0d, %s", $time,
               what, inj, arr, texp, to ? $sformatf("timed out in %0d", pulse) : "OKAY");
      if (to) begin
        if (rtt < min_rtt_to) min_rtt_to = rtt;
        if (arr + 1 >= pulse && arr <= pulse + 1) near_to++;
      end else begin
        if (rtt > max_rtt_ok) max_rtt_ok = rtt;
        if (arr + 2 >= texp) near_ok++;
      end
    end
  endtask

endclass
