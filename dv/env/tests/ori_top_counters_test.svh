// ori_top_counters_test: the performance counters (register specification, "Performance
// counters"), read through the C driver over DPI, against the C++ reference model.
//   1. Directed (the reference placement of TPNoC section 4.1 on the edge fabric: managers at
//      routers 0 and 1, subordinates at 15 and 8; on the hub the managers at 1 and 5 and the
//      subordinates at 7 and 3): counters cleared, then bursts one at a time, reads and
//      writes of random length with full or partial strobes. Every packet of every transaction
//      (AW or AR on VC2, W on VC1, B or R on VC0, sizes from the AXI model's packet layouts)
//      goes into the counter model (ori_model_cnt_add), which routes it and predicts the flits
//      of every router output port and of every NI per class. Counters frozen, then read: every
//      PORT_FLITS, NI_INJ_FLITS and NI_EJ_FLITS of every router position must equal the model;
//      every port's busy and stall must pass the model's bounds for the counted window
//      (ori_model_cnt_check); the MI read and write counts must equal the transactions each MI
//      completed, and the latency sum and maximum (NoC cycles, at the MI's AXI port) must agree
//      with the scoreboard's own measurement at the manager (endpoint cycles, 400 MHz) within
//      the clock ratio and the crossings' latency.
//   2. Freeze, clear and enable under random traffic from every MI: a frozen snapshot reads the
//      same twice while traffic runs; it grows after the unfreeze; a clear while frozen reads
//      zero everywhere and stays zero; with enable cleared the counters hold; every kind of
//      counter in the snapshot (busy, flits, stall, NI injected, NI ejected) has one that grew
//      after the unfreeze, so that each kind is seen to move. The snapshot is every counter of
//      the present ports and the NI of snap_routers routers spread over the fabric
//      (+top_cnt_snap=N, default 4). Every snapshot read is a status-chain access of about 175
//      NoC cycles, and a simulated cycle costs more the more transactions the bench handles,
//      so the traffic is kept light: at most ctl_cap transactions queued or outstanding per
//      MI (+top_cnt_cap=N, default 4), subordinates ready in ctl_sub_ready percent of the
//      cycles (+top_cnt_sub_ready=N, default 20; the backing up of their flits is what makes
//      the ports stall), gap NoC cycles between two snapshots (+top_cnt_gap=N, default 1000).
// Each phase prints a PROGRESS line (simulation time, NoC cycle, wall-clock time).
class ori_top_counters_test extends ori_top_base_test;

  // Crossing latencies allowed between the manager's and the MI's view of one transaction,
  // in NoC cycles (two clock-domain crossings, each at most four receiving-clock edges plus
  // the phase of the other clock).
  localparam int unsigned CrossSlack = 24;
  // Kinds of the snapshot's counters.
  localparam int unsigned NumKinds = 5;

  ori_top_hooks h;
  int unsigned  snap_routers;
  int unsigned  ctl_cap;
  int unsigned  ctl_sub_ready;
  int unsigned  gap;
  int unsigned  snap_kind     [       $];
  int unsigned  n_rd          [MaxPorts];
  int unsigned  n_wr          [MaxPorts];
  int unsigned  ep_lat_sum    [MaxPorts] [2];
  int unsigned  ep_lat_max    [MaxPorts] [2];

  function new(ori_top_cfg cfg, string name = "top_counters");
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.sub_interleave = 1'b0;
    snap_routers       = 4;
    ctl_cap            = 4;
    ctl_sub_ready      = 20;
    gap                = 1000;
    void'($value$plusargs("top_cnt_snap=%d", snap_routers));
    void'($value$plusargs("top_cnt_cap=%d", ctl_cap));
    void'($value$plusargs("top_cnt_sub_ready=%d", ctl_sub_ready));
    void'($value$plusargs("top_cnt_gap=%d", gap));
  endfunction

  // Phase, simulation time and NoC cycle, then the wall-clock time (from the shell, since the
  // simulator has no wall clock of its own).
  task progress(string phase);
    $display("%0t PROGRESS %s: NoC cycle %0d", $time, phase, env.ctl.cycle);
    $fflush();
    void'($system("date '+PROGRESS wall %T'"));
  endtask

  function bit is_partial(ori_axi_item it);
    bit [MaxStrbW-1:0] all;
    all = '0;
    for (int unsigned b = 0; b < cfg.data_w / 8; b++) all[b] = 1'b1;
    foreach (it.wstrb[k]) if ((it.wstrb[k] & all) != all) return 1'b1;
    return 1'b0;
  endfunction

  // Packets of one completed transaction into the counter model.
  function void model_add(int unsigned m, int unsigned s, ori_axi_item it);
    int unsigned mr;
    int unsigned sr;
    int          rc;
    mr = cfg.mi_router[m];
    sr = cfg.si_router[s];
    if (it.is_write) begin
      rc = ori_model_rel_dpi_pkg::ori_model_cnt_add(mr, sr, 2,
                                                    ori_model_axi_req_flits(cfg.model_cfg, 1));
      rc = ori_model_rel_dpi_pkg::ori_model_cnt_add(
          mr, sr, 1, ori_model_axi_w_flits(cfg.model_cfg, it.beats(), is_partial(it)));
      rc = ori_model_rel_dpi_pkg::ori_model_cnt_add(sr, mr, 0, 1);
    end else begin
      rc = ori_model_rel_dpi_pkg::ori_model_cnt_add(mr, sr, 2,
                                                    ori_model_axi_req_flits(cfg.model_cfg, 0));
      rc = ori_model_rel_dpi_pkg::ori_model_cnt_add(
          sr, mr, 0, ori_model_axi_r_flits(cfg.model_cfg, it.beats()));
    end
    if (rc < 0) fail($sformatf("counter model: route error from %0d to %0d", mr, sr));
  endfunction

  // One transaction at a time: send, wait until the scoreboard closed it.
  task one(int unsigned m, int unsigned s, bit is_write, int unsigned id);
    ori_axi_item it;
    int unsigned d;
    int unsigned c0;
    int unsigned s0;
    int unsigned x0;
    it = burst_to(m, s, id, is_write);
    d  = is_write ? 0 : 1;
    s0 = env.sb.lat_sum[d];
    x0 = env.sb.lat_cnt[d];
    env.send(m, it);
    model_add(m, s, it);
    c0 = env.ctl.cycle;
    while (env.sb.lat_cnt[d] == x0 && env.ctl.cycle - c0 < 20000) @(posedge env.ctl.clk_noc);
    if (env.sb.lat_cnt[d] == x0) begin
      fail($sformatf("MI %0d: %s not completed", m, it.sprint()));
      return;
    end
    if (is_write) n_wr[m]++;
    else n_rd[m]++;
    ep_lat_sum[m][d] += env.sb.lat_sum[d] - s0;
    if (env.sb.lat_sum[d] - s0 > ep_lat_max[m][d]) ep_lat_max[m][d] = env.sb.lat_sum[d] - s0;
    repeat (30) @(posedge env.ctl.clk_noc);
  endtask

  function bit lat_plausible(int unsigned n, int unsigned ep_sum, int unsigned ep_max,
                             int unsigned mi_sum, int unsigned mi_max, output string why);
    real r_sum;
    real r_max;
    r_sum = 1.25 * real'(ep_sum);
    r_max = 1.25 * real'(ep_max);
    why   = "";
    if (n == 0) return (mi_sum == 0 && mi_max == 0);
    if (real'(mi_sum) > r_sum + 2.0 * n || real'(mi_sum) + real'(CrossSlack * n) < r_sum)
      why = $sformatf(
          "sum %0d NoC cycles, the manager saw %0d endpoint cycles (x1.25 = %0.1f)",
          mi_sum,
          ep_sum,
          r_sum
      );
    if (real'(mi_max) > r_max + 2.0 || real'(mi_max) + real'(CrossSlack) < r_max)
      why = $sformatf(
          "%0smax %0d NoC cycles, the manager saw %0d endpoint cycles", why, mi_max, ep_max
      );
    return why == "";
  endfunction

  task directed();
    int unsigned              mis     [2];
    int unsigned              sis     [2];
    int unsigned              w0;
    int unsigned              window;
    int                       rule;
    int                       exp;
    string                    why;
    ori_top_hooks::port_cnt_t pc;
    ori_top_hooks::ni_cnt_t   nc;
    ori_top_hooks::mi_cnt_t   mc;
    int unsigned              checked;
    if (cfg.model_cfg == 2) begin
      mis = '{cfg.mi_of_router(1), cfg.mi_of_router(5)};
      sis = '{cfg.si_of_router(7), cfg.si_of_router(3)};
    end else begin
      mis = '{cfg.mi_of_router(0), cfg.mi_of_router(1)};
      sis = '{cfg.si_of_router(15), cfg.si_of_router(8)};
    end
    void'(ori_model_rel_dpi_pkg::ori_model_cnt_reset(cfg.model_cfg));
    h.cnt_clear();
    w0 = env.ctl.cycle;
    foreach (mis[i]) begin
      foreach (sis[j]) begin
        for (int unsigned n = 0; n < 6; n++) one(mis[i], sis[j], n % 2 == 0, n % 4);
      end
    end
    h.cnt_freeze(1'b1);
    progress("directed: counter reads");
    window  = env.ctl.cycle - w0;
    checked = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
        h.cnt_port(r, p, pc);
        exp = ori_model_rel_dpi_pkg::ori_model_cnt_port(r, p, 0);
        rule = ori_model_rel_dpi_pkg::ori_model_cnt_check(r, p, window, 0, pc.busy, pc.flits,
                                                          pc.stalls);
        if (pc.flits != exp || rule != 0) begin
          fail($sformatf(
               "router %0d port %0d: busy %0d flits %0d stall %0d; model: %0d flits%0s",
               r,
               p,
               pc.busy,
               pc.flits,
               pc.stalls,
               exp,
               rule != 0 ? $sformatf(
                   ", bound rule %0d broken", rule
               ) : ""
               ));
        end
        if (exp != 0) begin
          checked++;
          $display("COUNTERS router %0d port %0d: busy %0d flits %0d stall %0d (model %0d)", r, p,
                   pc.busy, pc.flits, pc.stalls, exp);
        end
      end
      h.cnt_ni(r, nc);
      for (int unsigned c = 0; c < 3; c++) begin
        if (nc.inj[c] != ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                r, 0, c
            ) || nc.ej[c] != ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                r, 1, c
            )) begin
          fail($sformatf(
               "router %0d class %0d: NI injected %0d ejected %0d; model %0d %0d",
               r,
               c,
               nc.inj[c],
               nc.ej[c],
               ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                   r, 0, c
               ),
               ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                   r, 1, c
               )
               ));
        end
      end
    end
    if (checked == 0) fail("no port carried a flit");
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      h.cnt_mi(cfg.mi_router[m], mc);
      if (mc.rd_count != n_rd[m] || mc.wr_count != n_wr[m]) begin
        fail($sformatf(
             "MI at router %0d: %0d reads %0d writes counted, %0d and %0d completed",
             cfg.mi_router[m],
             mc.rd_count,
             mc.wr_count,
             n_rd[m],
             n_wr[m]
             ));
      end
      if (!lat_plausible(
              n_rd[m], ep_lat_sum[m][1], ep_lat_max[m][1], mc.rd_lat_sum, mc.rd_lat_max, why
          )) begin
        fail($sformatf("MI at router %0d read latency: %s", cfg.mi_router[m], why));
      end
      if (!lat_plausible(
              n_wr[m], ep_lat_sum[m][0], ep_lat_max[m][0], mc.wr_lat_sum, mc.wr_lat_max, why
          )) begin
        fail($sformatf("MI at router %0d write latency: %s", cfg.mi_router[m], why));
      end
      if (n_rd[m] + n_wr[m] != 0) begin
        $display("COUNTERS MI router %0d: %0d reads sum %0d max %0d, %0d writes sum %0d max %0d %s",
                 cfg.mi_router[m], mc.rd_count, mc.rd_lat_sum, mc.rd_lat_max, mc.wr_count,
                 mc.wr_lat_sum, mc.wr_lat_max, "(NoC cycles)");
      end
    end
    $display("COUNTERS directed: %0d ports with traffic, window %0d cycles", checked, window);
    h.cnt_freeze(1'b0);
  endtask

  function string kind_name(int unsigned k);
    case (k)
      0:       return "busy";
      1:       return "flits";
      2:       return "stall";
      3:       return "NI injected";
      default: return "NI ejected";
    endcase
  endfunction

  // Counters of snap_routers routers spread over the fabric (every present port and the NI;
  // an absent port has no counters that could change). snap_kind[i] is the kind of v[i]
  // (kind_name), the same for every snapshot.
  task snap(output int unsigned v[$]);
    ori_top_hooks::port_cnt_t pc;
    ori_top_hooks::ni_cnt_t   nc;
    v.delete();
    snap_kind.delete();
    for (int unsigned k = 0; k < snap_routers; k++) begin
      int unsigned r;
      r = ((k * cfg.num_routers) / snap_routers + 1) % cfg.num_routers;
      for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
        if (!cfg.port_en[r][p]) continue;
        h.cnt_port(r, p, pc);
        v.push_back(pc.busy);
        v.push_back(pc.flits);
        v.push_back(pc.stalls);
        snap_kind.push_back(0);
        snap_kind.push_back(1);
        snap_kind.push_back(2);
      end
      if (cfg.ep_kind[r] == 0) continue;
      h.cnt_ni(r, nc);
      for (int unsigned c = 0; c < 3; c++) begin
        v.push_back(nc.inj[c]);
        v.push_back(nc.ej[c]);
        snap_kind.push_back(3);
        snap_kind.push_back(4);
      end
    end
  endtask

  function bit same(int unsigned a[$], int unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Counters of snapshot b above their value in snapshot a, per kind; fails when a kind has
  // none, since then the freeze, clear and enable checks would not see that kind move.
  function void check_grown(int unsigned a[$], int unsigned b[$]);
    int unsigned n   [NumKinds];
    int unsigned all [NumKinds];
    string       msg;
    n   = '{default: 0};
    all = '{default: 0};
    foreach (a[i]) begin
      all[snap_kind[i]]++;
      if (i < b.size() && b[i] > a[i]) n[snap_kind[i]]++;
    end
    msg = "";
    for (int unsigned k = 0; k < NumKinds; k++) begin
      msg = $sformatf("%s %s %0d of %0d", msg, kind_name(k), n[k], all[k]);
      if (n[k] == 0)
        fail($sformatf("no %s counter of the snapshot grew after the unfreeze", kind_name(k)));
    end
    $display("COUNTERS grew after the unfreeze:%s", msg);
  endfunction

  function int unsigned total(int unsigned v[$]);
    int unsigned n;
    n = 0;
    foreach (v[i]) n += v[i];
    return n;
  endfunction

  // The freeze, clear and enable checks under random traffic from every MI (at most ctl_cap
  // transactions queued or outstanding per MI). A snapshot takes a status-chain access per
  // counter, so the traffic runs on through every snapshot; the waits between snapshots
  // (gap NoC cycles) add time for the traffic to reach every counter.
  task control_under_traffic();
    ori_top_traffic_vseq vseq;
    int unsigned         a    [$];
    int unsigned         b    [$];
    cfg.set_random_backpressure();
    cfg.sub_ready_pct = ctl_sub_ready;
    env.apply_knobs();
    vseq            = new(env);
    vseq.txn_per_mi = 100000;
    vseq.cap        = ctl_cap;
    fork
      vseq.run();
    join_none
    repeat (2 * gap) @(posedge env.ctl.clk_noc);
    progress("control: freeze");
    h.cnt_freeze(1'b1);
    snap(a);
    repeat (gap) @(posedge env.ctl.clk_noc);
    snap(b);
    if (!same(a, b)) fail("frozen counters changed while traffic ran");
    if (total(a) == 0) fail("frozen snapshot is all zero under traffic");
    progress("control: unfreeze");
    h.cnt_freeze(1'b0);
    repeat (gap) @(posedge env.ctl.clk_noc);
    snap(b);
    foreach (a[i]) if (b[i] < a[i]) fail($sformatf("counter %0d went down after unfreeze", i));
    if (total(b) <= total(a)) fail("counters did not grow after the unfreeze");
    check_grown(a, b);
    progress("control: clear while frozen");
    h.cnt_freeze(1'b1);
    h.cnt_clear();
    snap(a);
    if (total(a) != 0)
      fail($sformatf("after a clear while frozen the counters sum to %0d", total(a)));
    repeat (gap) @(posedge env.ctl.clk_noc);
    snap(a);
    if (total(a) != 0) fail("cleared frozen counters counted");
    progress("control: enable clear");
    h.cnt_freeze(1'b0);
    repeat (gap) @(posedge env.ctl.clk_noc);
    h.cnt_enable(1'b0);
    snap(a);
    repeat (gap) @(posedge env.ctl.clk_noc);
    snap(b);
    if (!same(a, b)) fail("counters counted with enable clear");
    if (total(a) == 0) fail("no count after the unfreeze");
    h.cnt_enable(1'b1);
    $display("COUNTERS freeze, clear and enable checked under traffic (%0d counters each)",
             a.size());
    vseq.stop = 1'b1;
    progress("control: drain");
    drain(400000);
  endtask

  virtual task body();
    h = new(env);
    progress("directed: traffic");
    directed();
    progress("control: traffic");
    control_under_traffic();
    progress("end checks");
    errors += h.errors;
  endtask

endclass
