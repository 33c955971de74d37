// ori_top_reset_test: resets under traffic on the edge fabric, then traffic again.
//   1. Random traffic from every MI; in the middle of it the NoC reset and every endpoint
//      reset are asserted together (open transactions are lost: the bytes of writes in flight
//      become unknown to the scoreboard). After the release the driver's bring-up runs again
//      (the address map is back at its reset values and is reprogrammed) and random traffic
//      runs to completion.
//   2. Endpoint reset of the MI at router 3 while the other MIs keep sending: the MI's own
//      traffic is completed first (the quiesce handshake of the architecture is not built
//      yet, so the test waits for the manager to be idle), then its endpoint reset is pulsed
//      and it sends again.
//   3. Endpoint reset of the SI at router 11 while the MIs send to the other SIs: traffic to
//      it is stopped and drained first, then its reset is pulsed and it is a destination again.
class ori_top_reset_test extends ori_top_base_test;

  function new(ori_top_cfg cfg);
    super.new("top_reset_edge", cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.sub_lat_max = 8;
    cfg.decerr_pct  = 2;
    cfg.slverr_pct  = 2;
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    ori_top_traffic_vseq vseq_m;
    int unsigned         m;
    int unsigned         s;
    // 1. NoC reset under traffic
    vseq            = new(env);
    vseq.txn_per_mi = 100000;
    fork
      vseq.run();
    join_none
    repeat (6000) @(posedge env.ctl.clk_noc);
    vseq.stop = 1'b1;
    $display("%0t RESET NoC and endpoints under traffic: %0d transactions open", $time,
             env.sb.pending());
    if (env.sb.pending() == 0) fail("no traffic in flight at the NoC reset");
    env.noc_reset(50);
    repeat (10) @(posedge env.ctl.clk_noc);
    env.bringup();
    vseq            = new(env);
    vseq.txn_per_mi = 40;
    vseq.run();
    drain(300000);
    // 2. MI endpoint reset while the others send
    m                 = cfg.mi_of_router(3);
    vseq              = new(env);
    vseq.txn_per_mi   = 60;
    vseq.mi_active[m] = 1'b0;
    vseq_m            = new(env);
    vseq_m.txn_per_mi = 20;
    for (int unsigned k = 0; k < cfg.num_mi; k++) vseq_m.mi_active[k] = (k == m);
    fork
      vseq.run();
      begin
        bit ok;
        vseq_m.run();
        while (!env.mgr[m].idle() || env.sb.txn.exists(
            m
        ) && env.sb.txn[m].size() > 0) begin
          @(posedge env.ctl.clk_noc);
        end
        if (env.sb.pending() == 0) fail("no traffic in flight at the MI endpoint reset");
        $display("%0t RESET endpoint %0d (MI at router 3): %0d transactions open elsewhere", $time,
                 cfg.mi_ep[m], env.sb.pending());
        env.ep_reset(cfg.mi_ep[m], 30);
        vseq_m            = new(env);
        vseq_m.txn_per_mi = 20;
        for (int unsigned k = 0; k < cfg.num_mi; k++) vseq_m.mi_active[k] = (k == m);
        vseq_m.run();
      end
    join
    drain(300000);
    // 3. SI endpoint reset while the MIs send elsewhere
    s               = cfg.si_of_router(11);
    vseq            = new(env);
    vseq.txn_per_mi = 60;
    fork
      vseq.run();
      begin
        repeat (1500) @(posedge env.ctl.clk_noc);
        env.si_enabled[s] = 1'b0;
        while (env.sb.pending_to_si(s) > 0) @(posedge env.ctl.clk_noc);
        $display("%0t RESET endpoint %0d (SI at router 11): %0d transactions open elsewhere",
                 $time, cfg.si_ep[s], env.sb.pending());
        env.ep_reset(cfg.si_ep[s], 30);
        env.si_enabled[s] = 1'b1;
      end
    join
    drain(300000);
  endtask

endclass
