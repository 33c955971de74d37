// ori_net_perf_test: the latency and throughput figures of the requirements, on the network
// bench (real routers and NI flit ports).
// Zero-load head-flit latency: for every (source, destination) endpoint pair one 4-flit
// packet at a time, sinks always ready; head latency from the cycle the source NI accepts the
// head (inj_valid && inj_ready) to the cycle the destination NI hands it over (ej_valid &&
// ej_ready); every pair is compared with the reference model's budget (2 per router plus 4).
// Load: uniform random 4-flit packets, class uniform over the three classes, Bernoulli
// injection per node (a packet with probability rate / 4 per cycle), destination uniform over
// the other endpoints, sinks always ready. Each load point starts on an empty network: warm-up,
// measurement window, then injection stops and the network drains; packets created in the
// window are measured, latency from creation (source queueing included) to tail ejection;
// accepted throughput = flits ejected in the window per node and cycle. Zero-load reference:
// the same metric at rate 0.01. A point whose measured packets are not delivered within the
// drain limit is saturated; its network is reset before the next point.
// Sweep 0.05 to 1.0 in steps of 0.05, stopped two points past three times the zero-load
// latency, then bisection between the last point below and the first above; the saturation
// throughput is the accepted throughput of the highest rate whose latency stays at or below
// three times zero-load.
// With the bench's link error injection (+NET_INJ_PER=n, link layer on) the zero-load head
// pass runs without errors (injection held off) and every load point, the zero-load reference
// at 0.01 included, with errors; the figures are then printed as RESULT lines of their own
// (prefix link_err_), reported against the error-free targets without failing the test on
// them, since the requirements give no target under errors.
// On the torus (architecture, "Torus with dateline VCs") every RESULT line has the prefix
// torus_, and the farthest pair's head latency (the longest minimal path of the reference
// model) is a RESULT line with the target of 2 per router plus 4 over that path; the target
// of accepted load before three times zero-load of at least 1.5 times the mesh's compares two
// runs and is checked by make test on the RESULT lines of network_perf_edge and
// network_perf_torus (dv/tb/network/ori_net_perf_ratio.sh).
class ori_net_perf_test;

  localparam int unsigned PktLen = 4;

  ori_net_env  env;
  int unsigned warmup;
  int unsigned window;
  int unsigned drain_limit;
  int unsigned errors;
  real         zero_load;
  bit          with_errors;
  string       prefix;
  real         sweep_rate  [$];
  real         sweep_acc   [$];
  real         sweep_lat   [$];
  bit          sweep_sat   [$];

  function new(ori_net_env test_env);
    env         = test_env;
    warmup      = 1000;
    window      = 2000;
    drain_limit = 6000;
    errors      = 0;
    zero_load   = 0.0;
    void'($value$plusargs("NET_WINDOW=%d", window));
    with_errors = 1'b0;
    begin
      int unsigned per;
      if ($value$plusargs("NET_INJ_PER=%d", per)) with_errors = (per != 0);
    end
    prefix = {env.cfg.topo == ori_pkg::TopoTorus ? "torus_" : "", with_errors ? "link_err_" : ""};
  endfunction

  protected function void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Zero-load head latency of every pair; returns the corner-to-corner value.
  protected task zero_load_heads(output int unsigned corner);
    ori_ni_packet pkt;
    int unsigned  lat;
    int unsigned  budget;
    int unsigned  exact;
    int unsigned  lat_min;
    int unsigned  lat_max;
    int unsigned  over;
    int           corner_budget;
    int           corner_se;
    int           corner_de;
    int           far_len;
    int           far_lat;
    int           far_budget;
    int           far_src;
    int           far_dst;
    int           len;
    far_len          = 0;
    far_lat          = 0;
    far_budget       = 0;
    far_src          = 0;
    far_dst          = 0;
    corner           = 0;
    lat_min          = '1;
    lat_max          = 0;
    exact            = 0;
    over             = 0;
    corner_se        = 0;
    corner_de        = int'(env.num_ep) - 1;
    env.sb.keep_done = 1'b1;
    env.set_ready_pct(100);
    for (int unsigned se = 0; se < env.num_ep; se++) begin
      for (int unsigned de = 0; de < env.num_ep; de++) begin
        if (se == de) continue;
        void'(env.send(se, de, (se + de) % env.NumCls, PktLen));
        env.drain(1000, "zero-load latency");
        if (env.sb.done_q.size() != 1) begin
          fail(
              $sformatf(
              "zero-load latency %0d to %0d: packet not delivered", env.ep_node[se], env.ep_node[de]
              ));
          env.sb.done_q.delete();
          continue;
        end
        pkt = env.sb.done_q.pop_front();
        lat = pkt.t_head_ej - pkt.t_head_acc;
        budget = ori_model_dpi_pkg::ori_model_latency_budget(int'(env.cfg_idx), int'(pkt.src),
                                                             int'(pkt.dst));
        if (lat > budget) begin
          over++;
          fail($sformatf(
               "zero-load head latency %0d to %0d: %0d cycles, budget %0d",
               pkt.src,
               pkt.dst,
               lat,
               budget
               ));
        end
        // The specification's pipeline gives 2 per router plus 2 (doc/network.rst).
        if (lat + 2 == budget) exact++;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        len =
            ori_model_dpi_pkg::ori_model_path_len(int'(env.cfg_idx), int'(pkt.src), int'(pkt.dst));
        if (len > far_len || (len == far_len && int'(lat) > far_lat)) begin
          far_len    = len;
          far_lat    = int'(lat);
          far_budget = budget;
          far_src    = int'(pkt.src);
          far_dst    = int'(pkt.dst);
        end
        if (se == corner_se && de == corner_de) begin
          corner        = lat;
          corner_budget = budget;
        end
      end
    end
    env.sb.keep_done = 1'b0;
    $display("zero-load head latency: %0d pairs, %0d..%0d cycles, %0d over budget, %0d at 2n+2",
             env.num_ep * (env.num_ep - 1), lat_min, lat_max, over, exact);
    $display("RESULT %0szero_load_latency_corner %0d cycles target <= %0d", prefix, corner,
             corner_budget);
    $display(
        "RESULT %0szero_load_latency_farthest %0d cycles target <= %0d (%0d to %0d, %0d routers)",
        prefix, far_lat, far_budget, far_src, far_dst, far_len);
  endtask

  protected function int unsigned total_rx_flits();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < env.num_ep; e++) count += env.snk[e].rx_flits;
    return count;
  endfunction

  // One load point; returns accepted throughput, average latency and whether it saturated.
  protected task load_point(real rate, int unsigned win, output real accepted, output real lat,
                            output bit saturated);
    int unsigned  thresh;
    int unsigned  t_meas;
    int unsigned  t_end;
    int unsigned  rx0;
    int unsigned  rx1;
    int unsigned  t0;
    ori_ni_packet pkt;
    thresh = 32'(longint'(rate / real'(PktLen) * 4294967295.0));
    t_meas = env.now() + warmup;
    t_end  = t_meas + win;
    env.sb.clear_stats(t_meas, t_end);
    rx0 = 0;
    // Packets are created at the falling edge of cycle k, ahead of the sources' sampling at
    // its closing rising edge, and stamped k + 1: the first cycle the source can present them.
    // Creation at the rising edge would race with the sources and add a cycle to some packets.
    @(negedge env.mon.clk_i);
    while (env.now() < t_end) begin
      if (env.now() == t_meas) rx0 = total_rx_flits();
      for (int unsigned e = 0; e < env.num_ep; e++) begin
        if ($urandom() < thresh) begin
          pkt = env.send(e, env.random_dest(e), $urandom_range(env.NumCls - 1), PktLen, 1'b1);
        end
      end
      @(negedge env.mon.clk_i);
    end
    rx1       = total_rx_flits();
    accepted  = real'(rx1 - rx0) / real'(win * env.num_ep);
    t0        = env.now();
    saturated = 1'b0;
    while (env.sb.meas_outstanding != 0) begin
      if (env.now() - t0 > drain_limit) begin
        saturated = 1'b1;
        break;
      end
      env.wait_cycles(1);
    end
    lat = env.sb.avg_tail_latency();
    if (saturated) begin
      env.reset_under_traffic(10);
    end else begin
      env.drain(200000, $sformatf("load point %0.3f", rate));
    end
  endtask

  protected task sweep_point(real rate);
    real acc;
    real lat;
    bit  sat;
    load_point(rate, window, acc, lat, sat);
    sweep_rate.push_back(rate);
    sweep_acc.push_back(acc);
    sweep_lat.push_back(lat);
    sweep_sat.push_back(sat);
    $display("load point: offered %0.4f accepted %0.4f, latency %0.2f cycles%0s (%0d packets)",
             rate, acc, lat, sat ? ", saturated (not drained)" : "", env.sb.meas_pkts);
  endtask

  protected function bit above_knee(int unsigned i);
    return sweep_sat[i] || (sweep_lat[i] > 3.0 * zero_load);
  endfunction

  task run();
    int unsigned corner;
    real         acc;
    real         lat;
    bit          sat;
    real         lat_0p1;
    real         lo;
    real         hi;
    real         best_acc;
    real         best_rate;
    int unsigned past;
    int unsigned i_0p1;
    bit          torus;
    torus          = env.cfg.topo == ori_pkg::TopoTorus;
    env.mon.inj_en = 1'b0;
    zero_load_heads(corner);
    if (corner > 18) fail($sformatf("corner-to-corner head latency %0d > 18", corner));
    env.mon.inj_en = 1'b1;

    load_point(0.01, 4 * window, acc, lat, sat);
    zero_load = lat;
    $display("zero-load reference: offered 0.01, accepted %0.4f, latency %0.2f (%0d packets)", acc,
             lat, env.sb.meas_pkts);
    if (sat || env.sb.meas_pkts == 0) fail("zero-load reference point did not drain");

    past  = 0;
    i_0p1 = 0;
    for (int unsigned k = 1; k <= 20; k++) begin
      sweep_point(real'(k) * 0.05);
      if (k == 2) i_0p1 = sweep_rate.size() - 1;
      if (above_knee(sweep_rate.size() - 1)) past++;
      if (past >= 2) break;
    end
    lat_0p1 = sweep_lat[i_0p1];

    // Bisection between the highest rate at or below the knee and the lowest above it.
    lo      = 0.0;
    hi      = 1.0;
    foreach (sweep_rate[i]) begin
      if (!above_knee(i) && sweep_rate[i] > lo) lo = sweep_rate[i];
      if (above_knee(i) && sweep_rate[i] < hi) hi = sweep_rate[i];
    end
    if (hi <= 1.0 && lo > 0.0 && hi > lo) begin
      for (int unsigned step = 0; step < 3; step++) begin
        sweep_point((lo + hi) / 2.0);
        if (above_knee(sweep_rate.size() - 1)) hi = (lo + hi) / 2.0;
        else lo = (lo + hi) / 2.0;
      end
    end
    best_acc  = 0.0;
    best_rate = 0.0;
    foreach (sweep_rate[i]) begin
      if (!above_knee(i) && sweep_rate[i] >= best_rate) begin
        best_rate = sweep_rate[i];
        best_acc  = sweep_acc[i];
      end
    end

    $display("load sweep (4-flit packets, uniform random, latency from creation to tail):");
    $display("  %8s  %9s  %12s", "rate", "accepted", "avg latency");
    foreach (sweep_rate[i]) begin
      $display("  %8.4f  %9.4f  %12.2f%0s", sweep_rate[i], sweep_acc[i], sweep_lat[i],
               sweep_sat[i] ? "  saturated" : (above_knee(i) ? "  above 3x zero-load" : ""));
    end
    $display("zero-load reference latency %0.2f cycles; knee between rates %0.4f and %0.4f",
             zero_load, lo, hi);
    $display("RESULT %savg_latency_0p1 %0.2f cycles target <= 1.25 * zero_load %0.2f%s", prefix,
             lat_0p1, zero_load, with_errors ? " (reported)" : "");
    $display("RESULT %szero_load_reference %0.2f cycles (at offered 0.01)", prefix, zero_load);
    $display("RESULT %ssaturation_throughput %0.3f flits/node/cycle target >= %0s%s", prefix,
             best_acc, torus ? "1.5 * mesh (make test)" : "0.30", with_errors ? " (reported)" : "");
    if (with_errors) begin
      // No target under errors: reported only.
    end else if (lat_0p1 > 1.25 * zero_load) begin
      fail($sformatf(
           "average latency at 0.1 flits/node/cycle %0.2f > 1.25 * %0.2f", lat_0p1, zero_load));
    end
    if (!with_errors && !torus && best_acc < 0.30) begin
      fail($sformatf("saturation throughput %0.3f < 0.30 flits/node/cycle", best_acc));
    end
    env.check_quiescent("load sweep");
  endtask

endclass
