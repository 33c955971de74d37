// ori_router_random_test: random traffic through one router (router specification:
// pipeline, route computation, allocation, credits, reset), self-checking against the
// reference model's routes.
//   1. zero load: per present input port and VC one 3-flit packet to a routable destination;
//      every flit must reach the next router 2 cycles after it arrived;
//   2. streaming: one VC, 64 flits, no backpressure: throughput measured (1 flit/cycle);
//   3. random packets of 1 to 8 flits to random destinations (including ones the model
//      drops with ErrRoute) on every present input port and VC, random injection gaps and
//      random backpressure on every output; drained and checked for quiescence;
//   4. the same with reset asserted under traffic, then traffic resumed from fresh state;
//   5. a saturating phase with long backpressure that fills the buffers.
class ori_router_random_test;
  ori_router_env env;
  string         name;
  int            pkts_per_vc;
  int            gens_running;

  function new(ori_router_env environment, string test_name);
    this.env         = environment;
    this.name        = test_name;
    this.pkts_per_vc = 150;
  endfunction

  function ori_tb_flit_pkg::cw_vec_t rand_payload();
    return {$urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Push one packet of len flits on driver p, VC v.
  function void push_packet(int unsigned p, int unsigned v, int unsigned len, int unsigned dst);
    ori_tb_flit_pkg::tb_hdr_t h;
    ori_link_item             it;
    int unsigned              src;
    src = (p == int'(ori_pkg::PortLocal)) ? env.router : $urandom_range(env.c.num_routers - 1);
    for (int unsigned i = 0; i < len; i++) begin
      h  = make_hdr(i == 0, i == len - 1, 1'b0, v, dst, src);
      it = new(v, make_flit(env.c, h, rand_payload()));
      env.drv[p].push(it);
    end
  endfunction

  // A destination that the model routes from input p (-1 when there is none).
  function int routable_dst(int unsigned p);
    int cand[$];
    for (int d = 0; d < int'(env.c.num_routers); d++) if (env.route(p, d) >= 0) cand.push_back(d);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  task gen(int unsigned p, int unsigned v, int npkts);
    int sent;
    sent = 0;
    while (sent < npkts) begin
      @(posedge env.ctl.clk_i);
      if (env.ctl.rst_n !== 1'b1 || env.drv[p].queue[v].size() > 8) continue;
      if ($urandom_range(99) < 30) continue;
      push_packet(p, v, $urandom_range(8, 1), $urandom_range(env.c.num_routers - 1));
      sent++;
    end
    gens_running--;
  endtask

  task run_traffic(int npkts, int reset_after);
    gens_running = 0;
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!env.port_en[p]) continue;
      for (int v = 0; v < NumVc; v++) begin
        automatic int pp = p;
        automatic int vv = v;
        gens_running++;
        fork
          gen(pp, vv, npkts);
        join_none
      end
    end
    if (reset_after > 0) begin
      env.wait_cycles(reset_after);
      $display("%s: reset under traffic at cycle %0d", name, env.ctl.cycle);
      env.reset_dut(4);
    end
    while (gens_running > 0) @(posedge env.ctl.clk_i);
  endtask

  function void set_load(int max_delay, int max_idle);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      env.rcv[p].set_delay(0, $urandom_range(max_delay));
      env.drv[p].idle_pct = $urandom_range(max_idle);
    end
  endfunction

  task zero_load();
    int              dst;
    longint unsigned worst;
    worst = 0;
    set_load(0, 0);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!env.port_en[p]) continue;
      dst = routable_dst(p);
      if (dst < 0) continue;
      for (int v = 0; v < NumVc; v++) begin
        env.sb.clear_stats();
        push_packet(p, v, 3, dst);
        env.drain(200, $sformatf("zero load input %0d VC %0d", p, v));
        if (env.sb.out_flits != 3 || env.sb.min_lat != 2 || env.sb.max_lat != 2) begin
          env.fail($sformatf(
                   "zero load input %0d VC %0d to %0d: %0d flits, latency %0d..%0d%s",
                   p,
                   v,
                   dst,
                   env.sb.out_flits,
                   env.sb.min_lat,
                   env.sb.max_lat,
                   " cycles, expected 3 flits at 2"
                   ));
        end
        if (env.sb.max_lat > worst) worst = env.sb.max_lat;
      end
    end
    $display("RESULT router_zero_load_latency_%s %0d cycles target <= 2", name, worst);
  endtask

  task stream();
    int unsigned p;
    int          dst;
    real         thr;
    p = 0;
    while (!env.port_en[p]) p++;
    dst = routable_dst(p);
    set_load(0, 0);
    env.sb.clear_stats();
    for (int i = 0; i < 8; i++) push_packet(p, 0, 8, dst);
    env.drain(400, "stream");
    thr = (env.sb.out_flits > 1) ?
        real'(env.sb.out_flits - 1) / real'(env.sb.last_out_cycle - env.sb.first_out_cycle) : 0.0;
    $display("%s: stream input %0d VC 0 to %0d: %0d flits in cycles %0d..%0d", name, p, dst,
             env.sb.out_flits, env.sb.first_out_cycle, env.sb.last_out_cycle);
    $display("RESULT router_vc_stream_%s %0.3f flits/cycle target >= 1.0", name, thr);
    if (env.sb.out_flits != 64 || thr < 1.0) env.fail("one VC does not stream 1 flit/cycle");
  endtask

  task run();
    zero_load();
    stream();
    set_load(4, 50);
    run_traffic(pkts_per_vc, 0);
    env.drain(5000, "random traffic");
    $display("%s: random phase done at cycle %0d: %0d flits checked, %0d packets dropped", name,
             env.ctl.cycle, env.sb.out_flits, env.sb.dropped_pkts);
    set_load(3, 30);
    run_traffic(pkts_per_vc, 150);
    env.drain(5000, "random traffic with reset");
    set_load(0, 0);
    for (int p = 0; p < ori_pkg::NumPorts; p++) env.rcv[p].set_delay(2, 8);
    run_traffic(pkts_per_vc / 2, 0);
    env.drain(10000, "saturating traffic");
    $display("%s: done at cycle %0d", name, env.ctl.cycle);
  endtask

endclass
