// ori_net_env: environment of the network bench: one ori_ni_source and one ori_ni_sink per
// endpoint, the scoreboard fed from the sinks, and the shared checks of the network tests.
//   new(cfg_idx, cfg, mon)       cfg_idx: reference-model configuration index; mon: the
//                                endpoint link monitor
//   connect(bus)                 adds the agents of the next endpoint on its ori_ni_if
//   start()                      starts the agents, the scoreboard feed and the watchdog
//   send(se, de, cls, len, next_cycle)  new packet of len random flits from endpoint se to
//                                de, queued at its source; t_create = the cycle counter, plus
//                                one with next_cycle (a call between clock edges, for a
//                                packet the source can first present in the next cycle)
//   drain(limit, what)           waits until every packet is delivered and the endpoint links
//                                are idle; fails after limit cycles
//   check_quiescent(what)        nothing outstanding, no partial packet at a sink, every
//                                endpoint link's credit balance zero, no error event
//   probe_credits(what)          for every endpoint pair, with the destination's sink stalled,
//                                counts the flits each class accepts before backpressure and
//                                compares with the buffering the specification gives the
//                                path: 2 (NI class queue) + routers * vc_depth + ni_depth;
//                                a lost credit anywhere on the path lowers the count
//   reset_under_traffic(cycles)  asserts the bench reset for cycles and drops all outstanding
//                                packets
//   watchdog: while packets are outstanding, no flit delivered for wd_limit cycles fails
// errors counts the failures of the env; sb.errors those of the scoreboard.
class ori_net_env;

  localparam int unsigned NumCls = ori_pkg::NumClasses;

  int unsigned           cfg_idx;
  ori_pkg::cfg_t         cfg;
  int unsigned           num_ep;
  int unsigned           ep_node       [$];
  virtual ori_net_mon_if mon;
  ori_ni_source          src           [$];
  ori_ni_sink            snk           [$];
  ori_net_scoreboard     sb;
  int unsigned           next_id;
  int unsigned           errors;
  int unsigned           wd_limit;
  bit                    wd_fired;
  int unsigned           last_progress;

  function new(int unsigned model_cfg, ori_pkg::cfg_t net_cfg, virtual ori_net_mon_if mon_vif);
    cfg_idx       = model_cfg;
    cfg           = net_cfg;
    mon           = mon_vif;
    num_ep        = ori_pkg::num_ep(net_cfg);
    sb            = new();
    next_id       = 0;
    errors        = 0;
    wd_limit      = 2000;
    wd_fired      = 1'b0;
    last_progress = 0;
  endfunction

  // Endpoints are connected in ascending order, before start().
  function void connect(virtual ori_ni_if bus);
    ori_ni_source s;
    ori_ni_sink   k;
    int unsigned  e;
    e = ep_node.size();
    ep_node.push_back(ori_pkg::ep_router(cfg, e));
    s = new($sformatf("source%0d", ep_node[e]), bus);
    k = new($sformatf("sink%0d", ep_node[e]), bus, ep_node[e]);
    src.push_back(s);
    snk.push_back(k);
  endfunction

  function void fail(string msg);
    errors++;
    $error("cycle %0d: %s", mon.cycle, msg);
  endfunction

  function int unsigned now();
    return mon.cycle;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge mon.clk_i);
  endtask

  task start();
    if (ep_node.size() != num_ep)
      $fatal(1, "%0d endpoints connected, %0d expected", ep_node.size(), num_ep);
    for (int unsigned e = 0; e < num_ep; e++) begin
      automatic int unsigned ee = e;
      fork
        src[ee].run();
        snk[ee].run();
      join_none
    end
    fork
      feed();
      watchdog();
    join_none
  endtask

  protected task feed();
    forever begin
      @(posedge mon.clk_i);
      for (int unsigned e = 0; e < num_ep; e++) begin
        while (snk[e].pkt_q.size() > 0) sb.check(snk[e].pkt_q.pop_front());
      end
    end
  endtask

  function int unsigned pending_sources();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < num_ep; e++) count += src[e].pending();
    return count;
  endfunction

  protected task watchdog();
    int unsigned last_rx;
    int unsigned last_count;
    last_count = 0;
    forever begin
      @(posedge mon.clk_i);
      last_rx = 0;
      for (int unsigned e = 0; e < num_ep; e++) last_rx += snk[e].rx_flits;
      if (last_rx != last_count || sb.outstanding == 0 || !mon.rst_ni) begin
        last_count    = last_rx;
        last_progress = now();
      end else if (!wd_fired && now() - last_progress > wd_limit) begin
        wd_fired = 1'b1;
        fail($sformatf(
             "watchdog: no flit delivered for %0d cycles, %0d packets outstanding",
             wd_limit,
             sb.outstanding
             ));
        void'(sb.report_outstanding(10));
      end
    end
  endtask

  function ori_ni_packet send(int unsigned se, int unsigned de, int unsigned cls, int unsigned len,
                              bit next_cycle = 1'b0);
    ori_ni_packet pkt;
    pkt = new(next_id, ep_node[se], ep_node[de], cls, len, cfg.flit_data_w,
              now() + (next_cycle ? 1 : 0));
    next_id++;
    sb.add(pkt);
    src[se].send(pkt);
    return pkt;
  endfunction

  function void set_ready_pct(int unsigned pct);
    for (int unsigned e = 0; e < num_ep; e++) snk[e].set_ready_pct(pct);
  endfunction

  // Random endpoint other than se.
  function int unsigned random_dest(int unsigned se);
    int unsigned de;
    de = $urandom_range(num_ep - 2);
    return (de >= se) ? de + 1 : de;
  endfunction

  task drain(int unsigned limit, string what);
    int unsigned t0;
    t0 = now();
    while (sb.outstanding != 0 || pending_sources() != 0 || mon.idle_cycles < 16) begin
      if (now() - t0 > limit || wd_fired) begin
        fail($sformatf(
             "%s: drain incomplete after %0d cycles: %0d packets outstanding, %0d at sources",
             what,
             now() - t0,
             sb.outstanding,
             pending_sources()
             ));
        void'(sb.report_outstanding(10));
        return;
      end
      @(posedge mon.clk_i);
    end
  endtask

  function void check_quiescent(string what);
    if (sb.outstanding != 0) fail($sformatf("%s: %0d packets not delivered", what, sb.outstanding));
    for (int unsigned e = 0; e < num_ep; e++) begin
      if (snk[e].in_packet()) fail($sformatf("%s: partial packet at %s", what, snk[e].name));
      for (int unsigned v = 0; v < ori_pkg::num_vc(cfg); v++) begin
        if (mon.inj_balance[e][v] != 0) begin
          fail($sformatf(
               "%s: endpoint %0d VC %0d: %0d flits into the router without credit back",
               what,
               ep_node[e],
               v,
               mon.inj_balance[e][v]
               ));
        end
        if (mon.ej_balance[e][v] != 0) begin
          fail($sformatf(
               "%s: endpoint %0d VC %0d: %0d flits to the NI without credit back",
               what,
               ep_node[e],
               v,
               mon.ej_balance[e][v]
               ));
        end
      end
    end
    if (mon.err_count != 0) fail($sformatf("%s: %0d error events", what, mon.err_count));
  endfunction

  // Flits a path of the given router count holds with the sink stalled.
  function int unsigned path_capacity(int unsigned routers);
    return 2 + routers * cfg.vc_depth + cfg.ni_depth;
  endfunction

  int unsigned probes;
  int unsigned probe_fails;

  task probe_pair(int unsigned se, int unsigned de, string what);
    int unsigned base     [NumCls];
    int unsigned accepted;
    int unsigned routers;
    int unsigned cap;
    int unsigned t0;
    int          len;
    len =
        ori_model_dpi_pkg::ori_model_path_len(int'(cfg_idx), int'(ep_node[se]), int'(ep_node[de]));
    if (len <= 0) begin
      fail($sformatf("%s: reference model gives no path %0d to %0d", what, ep_node[se], ep_node[de]
           ));
      return;
    end
    routers = len;
    cap     = path_capacity(routers);
    snk[de].set_ready_pct(0);
    wait_cycles(2);
    for (int unsigned c = 0; c < NumCls; c++) begin
      base[c] = src[se].sent_flits_cls[c];
      for (int unsigned p = 0; p < (cap + 8) / 4 + 1; p++) void'(send(se, de, c, 4));
    end
    t0 = now();
    wait_cycles(8);
    while (now() - src[se].last_acc_cycle < 40 && now() - t0 < 4000) wait_cycles(1);
    for (int unsigned c = 0; c < NumCls; c++) begin
      accepted = src[se].sent_flits_cls[c] - base[c];
      probes++;
      if (accepted != cap) begin
        probe_fails++;
        fail($sformatf(
             "%s: %0d to %0d (%0d routers) VC %0d: %0d flits taken, sink stalled; expected %0d",
             what,
             ep_node[se],
             ep_node[de],
             routers,
             c,
             accepted,
             cap
             ));
      end
    end
    snk[de].set_ready_pct(100);
    drain(20000, what);
  endtask

  task probe_credits(string what);
    probes      = 0;
    probe_fails = 0;
    if (wd_fired || sb.outstanding != 0) begin
      fail($sformatf("%s: credit probe not run: the network did not drain", what));
      return;
    end
    for (int unsigned se = 0; se < num_ep; se++) begin
      for (int unsigned de = 0; de < num_ep; de++) begin
        if (se != de) probe_pair(se, de, what);
      end
    end
    $display("%s: credit probe of %0d (pair, VC) paths, %0d below or above the specified buffering",
             what, probes, probe_fails);
    check_quiescent({what, " after the credit probe"});
  endtask

  task reset_under_traffic(int unsigned cycles);
    @(posedge mon.clk_i);
    mon.rst_req <= 1'b1;
    wait_cycles(cycles);
    for (int unsigned e = 0; e < num_ep; e++) src[e].flush();
    sb.flush();
    mon.rst_req <= 1'b0;
    wait_cycles(4);
    for (int unsigned e = 0; e < num_ep; e++) snk[e].pkt_q.delete();
  endtask

endclass
