// ori_net_gating_test: router clock gating on the network bench (router specification, "Clock
// gating"; network document, "Latency").
// 1. Gating off: zero-load head-flit latency of every (source, destination) endpoint pair, one
//    4-flit packet at a time, sinks always ready, measured as ori_net_perf_test measures it
//    (head accepted by the source NI to head handed over by the destination NI); no router
//    cycle may be gated.
// 2. Gating on: the same pairs, each packet sent only once every router's gate is closed, so
//    that every router on the path wakes for it: every latency must equal that of phase 1 and
//    stay within the reference model's budget (2 per router plus 4); the corner-to-corner value
//    (first to last endpoint) is the figure of the requirements, at most 18 on the edge mesh.
// 3. Gating on: phases of random traffic (random rate, length, class, destination and sink
//    backpressure) separated by idle gaps; the scoreboard checks every packet; every router
//    must have gated cycles.
//    The routers' performance events (flits per output port, busy and stall) and the NI flit
//    ports' injected and ejected flits per class over these phases are compared with the C++
//    counter model (ori_model_cnt_add of every packet sent, ori_model_cnt_port, _ni, _check).
// The gate probe of ori_net_gate_if checks in every cycle of the run that a router's gated
// clock misses exactly the edges its gated_o announces.
class ori_net_gating_test;

  localparam int unsigned PktLen = 4;

  ori_net_env             env;
  virtual ori_net_gate_if gate;
  int unsigned            num_routers;
  int unsigned            errors;
  int unsigned            lat_off     [$];

  function new(ori_net_env test_env, virtual ori_net_gate_if gate_vif, int unsigned routers);
    env         = test_env;
    gate        = gate_vif;
    num_routers = routers;
    errors      = 0;
  endfunction

  protected function void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  protected task wait_all_gated(string what);
    int unsigned waited;
    waited = 0;
    while (!gate.all_gated(
        num_routers
    ) && waited < 100) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!gate.all_gated(num_routers))
      fail($sformatf("%s: not every router gated after %0d cycles", what, waited));
  endtask

  protected function longint unsigned total_gated();
    longint unsigned n;
    n = 0;
    for (int unsigned r = 0; r < num_routers; r++) n += gate.gated_cycles[r];
    return n;
  endfunction

  // Zero-load head latency of every pair; on: gating on, each packet into a fully gated network.
  protected task zero_load(bit on, output int unsigned corner, output int unsigned worst);
    ori_ni_packet pkt;
    int unsigned  lat;
    int unsigned  budget;
    int unsigned  k;
    int unsigned  differ;
    corner           = 0;
    worst            = 0;
    k                = 0;
    differ           = 0;
    env.sb.keep_done = 1'b1;
    env.set_ready_pct(100);
    for (int unsigned se = 0; se < env.num_ep; se++) begin
      for (int unsigned de = 0; de < env.num_ep; de++) begin
        if (se == de) continue;
        if (on)
          wait_all_gated($sformatf("before the packet %0d to %0d", env.ep_node[se], env.ep_node[de]
                         ));
        void'(env.send(se, de, (se + de) % env.NumCls, PktLen));
        env.drain(1000, on ? "zero-load latency, gating on" : "zero-load latency, gating off");
        if (env.sb.done_q.size() != 1) begin
          fail($sformatf(
               "zero-load %0d to %0d: packet not delivered", env.ep_node[se], env.ep_node[de]));
          env.sb.done_q.delete();
          k++;
          continue;
        end
        pkt = env.sb.done_q.pop_front();
        lat = pkt.t_head_ej - pkt.t_head_acc;
        budget = ori_model_dpi_pkg::ori_model_latency_budget(int'(env.cfg_idx), int'(pkt.src),
                                                             int'(pkt.dst));
        if (lat > budget) begin
          fail($sformatf(
               "zero-load head latency %0d to %0d%0s: %0d cycles, budget %0d",
               pkt.src,
               pkt.dst,
               on ? " with gating on" : "",
               lat,
               budget
               ));
        end
        if (!on) lat_off.push_back(lat);
        else if (lat != lat_off[k]) begin
          differ++;
          fail($sformatf(
               "zero-load head latency %0d to %0d: %0d cycles with gating on, %0d off",
               pkt.src,
               pkt.dst,
               lat,
               lat_off[k]
               ));
        end
        if (lat > worst) worst = lat;
        if (se == 0 && de == env.num_ep - 1) corner = lat;
        k++;
      end
    end
    env.sb.keep_done = 1'b0;
    $display("zero-load head latency, gating %0s: %0d pairs, worst %0d cycles, %0d differ from off",
             on ? "on" : "off", k, worst, differ);
  endtask

  // Counted events of the bench, for a difference over the random phases.
  typedef struct {
    longint unsigned busy[ori_pkg::MaxRouters][ori_pkg::NumPorts];
    longint unsigned flit[ori_pkg::MaxRouters][ori_pkg::NumPorts];
    longint unsigned stall[ori_pkg::MaxRouters][ori_pkg::NumPorts];
    longint unsigned inj[ori_pkg::MaxRouters][ori_pkg::NumClasses];
    longint unsigned ej[ori_pkg::MaxRouters][ori_pkg::NumClasses];
  } ev_t;

  protected function ev_t events();
    ev_t v;
    v.busy  = gate.ev_busy;
    v.flit  = gate.ev_flit;
    v.stall = gate.ev_stall;
    v.inj   = gate.ev_inj;
    v.ej    = gate.ev_ej;
    return v;
  endfunction

  // Performance events over the random phases against the counter model: flits of every
  // router output port and of every NI per class equal the model's routes of the packets sent;
  // busy and stall within the model's bounds for the window.
  protected function void check_events(ev_t a, ev_t b, int unsigned window);
    int          exp;
    int          rule;
    int unsigned node;
    int unsigned ports;
    ports = 0;
    for (int unsigned r = 0; r < num_routers; r++) begin
      for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
        exp = ori_model_rel_dpi_pkg::ori_model_cnt_port(int'(r), int'(p), 0);
        rule = ori_model_rel_dpi_pkg::ori_model_cnt_check(
            int'(r),
            int'(p),
            int'(window),
            0,
            int'(b.busy[r][p] - a.busy[r][p]),
            int'(b.flit[r][p] - a.flit[r][p]),
            int'(b.stall[r][p] - a.stall[r][p])
        );
        if (longint'(b.flit[r][p] - a.flit[r][p]) != longint'(exp) || rule != 0) begin
          fail($sformatf(
               "router %0d port %0d: busy %0d flit %0d stall %0d, model %0d flits%0s",
               r,
               p,
               b.busy[r][p] - a.busy[r][p],
               b.flit[r][p] - a.flit[r][p],
               b.stall[r][p] - a.stall[r][p],
               exp,
               rule != 0 ? $sformatf(
                   ", bound rule %0d broken", rule
               ) : ""
               ));
        end
        if (exp > 0) ports++;
      end
    end
    for (int unsigned e = 0; e < env.num_ep; e++) begin
      node = env.ep_node[e];
      for (int unsigned c = 0; c < env.NumCls; c++) begin
        if (longint'(b.inj[e][c] - a.inj[e][c]) != longint'(ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                int'(node), 0, int'(c)
            )) || longint'(b.ej[e][c] - a.ej[e][c]) !=
                longint'(ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                int'(node), 1, int'(c)
            ))) begin
          fail($sformatf(
               "NI %0d class %0d: %0d injected %0d ejected, model %0d %0d",
               node,
               c,
               b.inj[e][c] - a.inj[e][c],
               b.ej[e][c] - a.ej[e][c],
               ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                   int'(node), 0, int'(c)
               ),
               ori_model_rel_dpi_pkg::ori_model_cnt_ni(
                   int'(node), 1, int'(c)
               )
               ));
        end
      end
    end
    $display("performance events of %0d ports with traffic and %0d NIs checked against the model",
             ports, env.num_ep);
  endfunction

  protected task random_phase(int unsigned cycles);
    int unsigned rate_pct[$];
    for (int unsigned e = 0; e < env.num_ep; e++) begin
      rate_pct.push_back($urandom_range(1, 20));
      env.snk[e].set_ready_pct($urandom_range(40, 100));
    end
    repeat (cycles) begin
      for (int unsigned e = 0; e < env.num_ep; e++) begin
        if ($urandom_range(99) < rate_pct[e]) begin
          ori_ni_packet pkt;
          pkt =
              env.send(e, env.random_dest(e), $urandom_range(env.NumCls - 1), $urandom_range(1, 8));
          if (ori_model_rel_dpi_pkg::ori_model_cnt_add(
                  int'(pkt.src), int'(pkt.dst), int'(pkt.cls), pkt.payload.size()
              ) < 0) begin
            fail($sformatf("counter model: no route from %0d to %0d", pkt.src, pkt.dst));
          end
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task run();
    int unsigned     corner_off;
    int unsigned     corner_on;
    int unsigned     worst;
    longint unsigned g0;
    longint unsigned g_rnd      [$];
    ev_t             ev0;
    int unsigned     t0;
    gate.clkgate_en <= 1'b0;
    env.wait_cycles(2);
    g0 = total_gated();
    zero_load(1'b0, corner_off, worst);
    if (total_gated() != g0)
      fail($sformatf("gating off: %0d gated router cycles", total_gated() - g0));

    gate.clkgate_en <= 1'b1;
    zero_load(1'b1, corner_on, worst);
    $display("RESULT zero_load_latency_corner_gated %0d cycles target <= %0d", corner_on,
             ori_model_dpi_pkg::ori_model_latency_budget(int'(env.cfg_idx), int'(env.ep_node[0]),
                                                         int'(env.ep_node[env.num_ep-1])));
    if (env.cfg_idx <= 1 && corner_on > 18) begin
      fail($sformatf("corner-to-corner head latency with gating on %0d > 18", corner_on));
    end

    for (int unsigned r = 0; r < num_routers; r++) g_rnd.push_back(gate.gated_cycles[r]);
    void'(ori_model_rel_dpi_pkg::ori_model_cnt_reset(int'(env.cfg_idx)));
    ev0 = events();
    t0  = env.now();
    for (int unsigned ph = 0; ph < 6; ph++) begin
      random_phase(300);
      env.set_ready_pct(100);
      env.drain(100000, $sformatf("gated traffic phase %0d", ph));
      env.wait_cycles($urandom_range(40, 5));
    end
    env.check_quiescent("gated random traffic");
    check_events(ev0, events(), env.now() - t0);
    for (int unsigned r = 0; r < num_routers; r++) begin
      $display("router %0d: %0d gated cycles in the random phases", r,
               gate.gated_cycles[r] - g_rnd[r]);
      if (gate.gated_cycles[r] == g_rnd[r])
        fail($sformatf("router %0d: no gated cycle in the random phases", r));
    end
    $display("gating test: %0d packets checked, %0d gate probe mismatches", env.sb.matched,
             gate.probe_errors);
  endtask

endclass
