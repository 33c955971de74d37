// ori_top_timeout_test: MI timeout at the top level (top_timeout_edge, top_timeout_hub).
//   1. TIMEOUT_LIMIT 500 ticks, TIMEOUT_PRESCALE 0 (a tick per NoC cycle). The subordinate of
//      SI s answers after 600 endpoint cycles (750 NoC cycles: after the limit, before the
//      pending drop is retired a second limit later); a read and a write of MI m to it are
//      answered SLVERR by the MI (R with len + 1 beats and RLAST), the timeout interrupt is
//      taken and serviced (a record of m's router with the timeout flag), and the late
//      responses, which the subordinate gives later, never reach the manager. The driver
//      reads NI_EVT_CNT of m's router: 2 timeouts, 2 late drops.
//   2. The corner case "a timeout in the cycle its late response arrives": single-beat reads
//      one at a time with the subordinate's latency stepped across the boundary (coarse steps
//      up to the first timeout, then one endpoint cycle at a time around it); each read must
//      end OKAY with its data or SLVERR by the timeout, never both and never neither. The
//      probes count timeouts within 3 NoC cycles of a VC0 head arriving at the MI
//      (coverage to_late); the test requires at least one, and both outcomes.
class ori_top_timeout_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  virtual task body();
    int unsigned m;
    int unsigned s;
    int unsigned mr;
    ori_axi_item rd;
    ori_axi_item wr;
    int          v;
    int unsigned lat;
    int unsigned first_to;
    int unsigned n_ok;
    int unsigned n_to;
    bit          found;
    bit          to;
    m  = 0;
    s  = cfg.num_si - 1;
    mr = cfg.mi_router[m];
    env.esb.expect_timeouts();
    env.drv.timeout_setup(500, 0);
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
    env.drv.ni_evt_count(mr, 5, v);
    if (v != 2) fail($sformatf("NI_EVT_CNT timeout of router %0d reads %0d, expected 2", mr, v));
    env.drv.ni_evt_count(mr, 4, v);
    if (v != 2) fail($sformatf("NI_EVT_CNT late_drop of router %0d reads %0d, expected 2", mr, v));
    // 2. Sweep across the boundary
    first_to = 0;
    n_ok     = 0;
    n_to     = 0;
    for (lat = 250; lat < 520 && first_to == 0; lat += 16) begin
      sweep_one(m, s, lat, to);
      if (to) first_to = lat;
    end
    if (first_to == 0) fail("no read timed out in the coarse sweep");
    for (lat = first_to - 24; lat <= first_to + 4; lat++) begin
      sweep_one(m, s, lat, to);
      if (to) n_to++;
      else n_ok++;
    end
    $display("%0t TIMEOUT sweep: first timeout at latency %0d; fine sweep %0d OKAY, %0d %s %0d",
             $time, first_to, n_ok, n_to, "timed out; to_late", env.cov.to_late_hits);
    if (n_ok == 0 || n_to == 0) fail("the fine sweep did not cross the boundary");
    if (env.cov.to_late_hits == 0) fail("no timeout within 3 cycles of a response arrival");
    env.sub[s].lat_min = 0;
    env.sub[s].lat_max = 0;
  endtask

  function automatic bit timed_out(ori_axi_item it);
    foreach (it.resp[k]) if (it.resp[k] != ori_pkg::AxiRespSlverr) return 1'b0;
    return it.resp.size() > 0;
  endfunction

  // One read with subordinate latency lat; to = 1 when it timed out.
  task automatic sweep_one(int unsigned m, int unsigned s, int unsigned lat, output bit to);
    ori_axi_item rd;
    env.sub[s].lat_min = lat;
    env.sub[s].lat_max = lat;
    rd                 = incr_to(m, s, 5, 1'b0, 0, (lat % 64) * 8);
    env.send(m, rd);
    env.sb.allow_timeout(m, rd.serial);
    wait_done(rd, 20000);
    to = timed_out(rd);
    // Let a late response drain before the next read.
    repeat (lat * 2 + 600) @(posedge env.ctl.clk_noc);
  endtask

endclass
