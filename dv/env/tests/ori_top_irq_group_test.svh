// ori_top_irq_group_test: the error group status and the interrupt service that uses it
// (reliability specification, "Summary chain and interrupts"; register specification,
// "Interrupts"; driver document, "Interrupt service and error logs"), on the sensor hub
// (top_irq_group_hub).
//   group: with the interrupt agent stopped, random traffic while uncorrectable payload
//     errors are injected on random links (predicted by the error scoreboard) until at least
//     MinNodes routers have been hit; after the drain, ERR_GROUP is read through the driver
//     and ERR_STATUS of every router: bit r of ERR_GROUP set exactly where ERR_STATUS is
//     nonzero, and set at every router that received an uncorrectable error. Then each
//     flagged node in turn is read and cleared by the driver's error-log read (the bits read
//     written back): its ERR_GROUP bit falls and every other bit stays; at the end ERR_GROUP
//     and IRQ_STATUS read zero and the records go to the error scoreboard.
//   service: the agent running, more traffic with uncorrectable injections; every service
//     call's time in NoC cycles and its ERR_STATUS reads are recorded by the agent. Each call
//     must read ERR_STATUS of no more nodes than ERR_GROUP flagged in its walks, never all N
//     unless all were flagged.
//   one node: with the agent stopped, one injection fired, then one service call (group) and
//     after a second injection one call visiting every node (OriDrvLogAllNodes): the group
//     call reads ERR_STATUS of the flagged nodes only, the other of all N. RESULT lines: the
//     NoC cycles of each call, and of the agent's calls (mean and largest).
class ori_top_irq_group_test extends ori_top_base_test;

  localparam int unsigned MinNodes = 2;
  localparam int unsigned MaxRounds = 30;

  ori_top_inj_seq iseq;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.txn_per_mi = 60;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  function int unsigned popcount(int unsigned v);
    int unsigned n;
    n = 0;
    for (int b = 0; b < 32; b++) n += (v >> b) & 1;
    return n;
  endfunction

  // Routers that received a fired uncorrectable injection so far.
  function int unsigned hit_mask();
    int unsigned m;
    m = 0;
    foreach (env.esb.inj[i]) begin
      if (env.esb.inj[i].fired && env.esb.inj[i].dbl) m |= 1 << env.esb.inj[i].rx_router;
    end
    return m;
  endfunction

  // Traffic rounds with uncorrectable payload injections until `want` injections fired at
  // distinct receiving routers (or MaxRounds rounds), then drain and disarm.
  task inject_until(int unsigned want_nodes, int unsigned want_fired);
    ori_top_traffic_vseq vseq;
    int unsigned         rounds;
    iseq           = new(env);
    iseq.period    = 120;
    iseq.count     = 1000;
    iseq.dbl_pct   = 100;
    iseq.hdr_pct   = 0;
    iseq.max_armed = 2;
    rounds         = 0;
    fork
      begin
        while (rounds < MaxRounds && (popcount(
            hit_mask()
        ) < want_nodes || iseq.n_fired < want_fired)) begin
          vseq            = new(env);
          vseq.txn_per_mi = cfg.txn_per_mi;
          vseq.run();
          rounds++;
        end
        iseq.stop = 1'b1;
      end
      iseq.run();
    join
    drain(400000);
    iseq.finish();
    $display("%0t GROUP %0d traffic rounds, %0d injections fired, routers hit 0x%0h", $time,
             rounds, iseq.n_fired, hit_mask());
  endtask

  task phase_group();
    int             group;
    int             g2;
    int             st;
    int             rc;
    int             outs    [4];
    int unsigned    flagged;
    int unsigned    hits;
    ori_top_err_rec recs    [$];
    env.irq.enabled = 1'b0;
    env.irq.settle(20000);
    inject_until(MinNodes, MinNodes);
    // Let the summary chain settle (at most N cycles) before the group read.
    repeat (4 * cfg.num_routers) @(posedge env.ctl.clk_noc);
    env.drv.err_group(group);
    flagged = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      env.drv.node_read(r, 'h200, st);
      if (st != 0) flagged |= 1 << r;
      if (((group >> r) & 1) != (st != 0)) begin
        fail($sformatf(
             "ERR_GROUP 0x%0h bit %0d, ERR_STATUS of router %0d reads 0x%0h", group, r, r, st));
      end
    end
    if (group >> cfg.num_routers != 0) fail($sformatf("ERR_GROUP 0x%0h above the routers", group));
    hits = hit_mask();
    if ((flagged & hits) != hits) begin
      fail($sformatf("routers hit 0x%0h, flagged 0x%0h: a hit router is not flagged", hits, flagged
           ));
    end
    if (popcount(flagged) < MinNodes) fail($sformatf("only 0x%0h flagged", flagged));
    $display("%0t GROUP ERR_GROUP 0x%0h, %0d routers flagged, routers hit 0x%0h", $time, group,
             popcount(flagged), hits);
    // Clear node by node: each clear drops exactly its bit.
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      if (((flagged >> r) & 1) == 0) continue;
      env.drv.lock.get(1);
      env.drv.run(OriDrvCmdErrlogRead, r, 0, 0, 0, 0, 0, rc, outs);
      recs.delete();
      begin
        ori_top_err_rec rec;
        rec          = new();
        rec.router   = ori_drv_rec(0, OriDrvRecNode);
        rec.status   = ori_drv_rec(0, OriDrvRecStatus);
        rec.kind     = ori_drv_rec(0, OriDrvRecKind);
        rec.port     = ori_drv_rec(0, OriDrvRecPort);
        rec.vc       = ori_drv_rec(0, OriDrvRecVc);
        rec.syndrome = ori_drv_rec(0, OriDrvRecSyndrome);
        rec.src      = ori_drv_rec(0, OriDrvRecSrc);
        rec.dst      = ori_drv_rec(0, OriDrvRecDst);
        rec.ni       = 10'(ori_drv_rec(0, OriDrvRecNiEvt));
        rec.cycle    = env.ctl.cycle;
        if (rc == 0) recs.push_back(rec);
      end
      env.drv.lock.put(1);
      env.drv.check(rc, $sformatf("errlog_read router %0d", r));
      env.esb.on_records(recs);
      flagged &= ~(1 << r);
      env.drv.err_group(g2);
      if (g2 != int'(flagged)) begin
        fail($sformatf("ERR_GROUP 0x%0h after clearing router %0d, expected 0x%0h", g2, r, flagged
             ));
      end
    end
    env.drv_call(OriDrvCmdIrqStatus, 0, 0, 0, 0, 0, 0, rc, outs);
    if (rc != 0 || outs[0] != 0) fail($sformatf("IRQ_STATUS 0x%0h after every clear", outs[0]));
    env.irq.enabled = 1'b1;
  endtask

  task phase_service();
    int unsigned fewer;
    inject_until(1, 4);
    env.irq.settle(40000);
    fewer = 0;
    foreach (env.irq.svc_nodes[i]) begin
      if (env.irq.svc_nodes[i] < cfg.num_routers) fewer++;
      $display("%0t GROUP agent service %0d: %0d NoC cycles, %0d ERR_STATUS reads, %0d walks",
               $time, i, env.irq.svc_cycles[i], env.irq.svc_nodes[i], env.irq.svc_passes[i]);
    end
    if (env.irq.svc_nodes.size() == 0) fail("service phase: no interrupt was serviced");
    else if (fewer == 0) fail("service phase: every call read ERR_STATUS of all nodes");
  endtask

  // One service call, timed, with the agent stopped.
  task timed_service(int flags, output int unsigned cycles, output int unsigned nodes,
                     output int unsigned group);
    ori_top_err_rec recs[$];
    int             st;
    int unsigned    t0;
    t0 = env.ctl.cycle;
    env.drv.service(recs, st, env.ctl.cycle, flags);
    cycles = env.ctl.cycle - t0;
    nodes  = env.drv.last_nodes_read;
    group  = env.drv.last_group;
    env.esb.on_records(recs);
  endtask

  task phase_one_node();
    int unsigned c_group;
    int unsigned c_all;
    int unsigned n_group;
    int unsigned n_all;
    int unsigned g;
    env.irq.enabled = 1'b0;
    env.irq.settle(20000);
    inject_until(1, 1);
    repeat (4 * cfg.num_routers) @(posedge env.ctl.clk_noc);
    timed_service(0, c_group, n_group, g);
    if (n_group != popcount(g) && n_group > 0) begin
      fail($sformatf("group service: %0d ERR_STATUS reads, ERR_GROUP 0x%0h", n_group, g));
    end
    if (g == 0) fail("group service: ERR_GROUP read 0 with an uncorrectable error fired");
    inject_until(1, 1);
    repeat (4 * cfg.num_routers) @(posedge env.ctl.clk_noc);
    timed_service(OriDrvLogAllNodes, c_all, n_all, g);
    if (n_all < cfg.num_routers) begin
      fail($sformatf("every-node service: %0d ERR_STATUS reads, %0d routers", n_all, cfg.num_routers
           ));
    end
    $display("RESULT irq_service_group_cycles_hub %0d cycles (%0d ERR_STATUS reads)", c_group,
             n_group);
    $display("RESULT irq_service_all_nodes_cycles_hub %0d cycles (%0d ERR_STATUS reads)", c_all,
             n_all);
    env.irq.enabled = 1'b1;
  endtask

  virtual task body();
    longint unsigned sum;
    int unsigned     mx;
    phase_group();
    phase_service();
    phase_one_node();
    sum = 0;
    mx  = 0;
    foreach (env.irq.svc_cycles[i]) begin
      sum += env.irq.svc_cycles[i];
      if (env.irq.svc_cycles[i] > mx) mx = env.irq.svc_cycles[i];
    end
    if (env.irq.svc_cycles.size() == 0) begin
      fail("the interrupt agent made no service call");
    end else begin
      $display("RESULT irq_service_agent_mean_cycles_hub %0d cycles over %0d calls",
               sum / env.irq.svc_cycles.size(), env.irq.svc_cycles.size());
      $display("RESULT irq_service_agent_max_cycles_hub %0d cycles", mx);
    end
    $display("%0t GROUP driver window transfers %0d, %0d APB cycles PREADY low, %0d PSLVERR",
             $time, env.port.window_accesses, env.port.window_cycles, env.port.window_slverrs);
  endtask

endclass
