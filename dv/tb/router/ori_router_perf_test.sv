// ori_router_perf_test: the router's performance events (router specification, "Performance
// events") against their definitions, cycle by cycle (ori_router_wire_log), and against the
// reference model's routes. Only routable destinations, no errors.
//   1. lone packets: from every present input to every output it can reach, one 5-flit packet
//      into an idle router without backpressure: flit = busy = 5 and stall = 0 on its output
//      port, every event zero on the others (the specification's bound for a lone packet);
//   2. credit stalls: per present output, a 16-flit packet against a receiver that keeps each
//      flit 12 cycles (more than a buffer's worth waits for credits): stall > 0;
//   3. two packets on the same output VC from two inputs (the second head waits for VC
//      allocation, which is no stall) and on two VCs of one output, both without credits (one
//      stall cycle per cycle, whatever number of VCs wait), under backpressure;
//   4. random packets of 1 to 8 flits on every input and VC with random backpressure, then a
//      saturating phase; the flits of each port equal the model's count of flits routed there.
// Every phase starts on an idle router with every credit home and is drained and checked by
// the scoreboard; busy, flit and stall are compared in every cycle of every phase.
class ori_router_perf_test;
  ori_router_env      env;
  ori_router_wire_log log;
  string              name;
  int                 errors;
  int unsigned        serial;
  int                 running;
  longint unsigned    exp_flits[ori_pkg::NumPorts];

  function new(ori_router_env environment, string test_name);
    env    = environment;
    name   = test_name;
    errors = 0;
    serial = 1;
    log    = new(environment);
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  // One packet of len flits on input p, VC v, to dst; each flit numbered in its payload.
  function void push_packet(int unsigned p, int unsigned v, int unsigned len, int unsigned dst);
    ori_tb_flit_pkg::tb_hdr_t h;
    ori_tb_flit_pkg::cw_vec_t pl;
    ori_link_item             it;
    int unsigned              src;
    int                       o;
    src = (p == int'(ori_pkg::PortLocal)) ? env.router : $urandom_range(env.c.num_routers - 1);
    o   = env.route(p, dst);
    if (o < 0) fail($sformatf("test error: input %0d to %0d has no route", p, dst));
    else exp_flits[o] += len;
    for (int unsigned i = 0; i < len; i++) begin
      h                                    = make_hdr(i == 0, i == len - 1, 1'b0, v, dst, src);
      pl                                   = {$urandom, $urandom, $urandom, $urandom, $urandom};
      pl[ori_router_wire_log::SerialW-1:0] = ori_router_wire_log::SerialW'(serial);
      serial++;
      it = new(v, make_flit(env.c, h, pl));
      env.drv[p].push(it);
    end
  endfunction

  // A destination that input p routes to output o (-1: none).
  function int dst_for(int unsigned p, int unsigned o);
    int cand[$];
    for (int d = 0; d < int'(env.c.num_routers); d++)
    if (env.route(p, d) == int'(o)) cand.push_back(d);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function int routable_dst(int unsigned p);
    int cand[$];
    for (int d = 0; d < int'(env.c.num_routers); d++) if (env.route(p, d) >= 0) cand.push_back(d);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function void clear_expect();
    for (int p = 0; p < ori_pkg::NumPorts; p++) exp_flits[p] = 0;
  endfunction

  function void no_backpressure();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      env.rcv[p].set_delay(0, 0);
      env.drv[p].idle_pct = 0;
    end
  endfunction

  // Further checks of a phase's cycles by a derived test.
  virtual function void check_more(longint unsigned c0, longint unsigned c1, string where);
  endfunction

  // Drain, then check the events of every cycle since c0 and the flit totals.
  task finish_phase(longint unsigned c0, string where, bit lone_port_check = 1'b0,
                    int lone_port = -1, int unsigned lone_len = 0);
    longint unsigned c1;
    longint unsigned b;
    longint unsigned f;
    longint unsigned s;
    env.drain(20000, where);
    c1 = log.now() - 1;
    log.check_perf(c0, c1, where);
    check_more(c0, c1, where);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      b = log.sum(p, 0, c0, c1);
      f = log.sum(p, 1, c0, c1);
      s = log.sum(p, 2, c0, c1);
      if (f != exp_flits[p]) begin
        fail($sformatf(
             "%s: output %0d: %0d flits counted, the model routes %0d there",
             where,
             p,
             f,
             exp_flits[p]
             ));
      end
      if (f > b || s > b || b > c1 - c0 + 1) begin
        fail($sformatf(
             "%s: output %0d: busy %0d flit %0d stall %0d break flit, stall <= busy <= %0d",
             where,
             p,
             b,
             f,
             s,
             c1 - c0 + 1
             ));
      end
      if (lone_port_check) begin
        if (p == lone_port && (b != lone_len || f != lone_len || s != 0)) begin
          fail($sformatf(
               "%s: output %0d: busy %0d flit %0d stall %0d, lone packet gives %0d %0d 0",
               where,
               p,
               b,
               f,
               s,
               lone_len,
               lone_len
               ));
        end
        if (p != lone_port && (b != 0 || f != 0 || s != 0)) begin
          fail($sformatf(
               "%s: output %0d off the path: busy %0d flit %0d stall %0d", where, p, b, f, s));
        end
      end
      if (!lone_port_check && (b != 0 || f != 0 || s != 0)) begin
        $display("%s: %s output %0d: busy %0d flits %0d stall %0d in %0d cycles", name, where, p,
                 b, f, s, c1 - c0 + 1);
      end
    end
    clear_expect();
  endtask

  task lone_packets();
    int              dst;
    int              n;
    longint unsigned c0;
    no_backpressure();
    n = 0;
    for (int i = 0; i < ori_pkg::NumPorts; i++) begin
      if (!env.port_en[i]) continue;
      for (int o = 0; o < ori_pkg::NumPorts; o++) begin
        dst = dst_for(i, o);
        if (dst < 0) continue;
        c0 = log.now() + 1;
        @(posedge env.ctl.clk_i);
        push_packet(i, $urandom_range(NumVc - 1), 5, dst);
        finish_phase(c0, $sformatf("lone packet %0d to %0d", i, o), 1'b1, o, 5);
        n++;
      end
    end
    $display("%s: %0d lone packets checked", name, n);
  endtask

  task credit_stalls();
    int              i;
    int              dst;
    longint unsigned c0;
    longint unsigned s;
    for (int o = 0; o < ori_pkg::NumPorts; o++) begin
      if (!env.port_en[o]) continue;
      dst = -1;
      for (i = 0; i < ori_pkg::NumPorts && dst < 0; i++) begin
        if (env.port_en[i]) dst = dst_for(i, o);
        if (dst >= 0) break;
      end
      if (dst < 0) continue;
      no_backpressure();
      env.rcv[o].set_delay(12, 12);
      c0 = log.now() + 1;
      @(posedge env.ctl.clk_i);
      push_packet(i, 1, 16, dst);
      finish_phase(c0, $sformatf("credit stall at output %0d", o));
      s = log.sum(o, 2, c0, log.now() - 1);
      if (s == 0) fail($sformatf("credit stall at output %0d: no stall cycle counted", o));
      $display("RESULT router_credit_stall_%s_out%0d %0d stall cycles", name, o, s);
    end
  endtask

  task shared_output();
    int              ia;
    int              ib;
    int              o;
    int              da;
    int              db;
    longint unsigned c0;
    // Two inputs with a common output.
    for (o = 0; o < ori_pkg::NumPorts; o++) begin
      ia = -1;
      ib = -1;
      for (int i = 0; i < ori_pkg::NumPorts; i++) begin
        if (!env.port_en[i] || dst_for(i, o) < 0) continue;
        if (ia < 0) ia = i;
        else if (ib < 0) ib = i;
      end
      if (ia >= 0 && ib >= 0) break;
    end
    if (ia < 0 || ib < 0) begin
      $display("%s: no output reached from two inputs; shared-output phase not run", name);
      return;
    end
    da = dst_for(ia, o);
    db = dst_for(ib, o);
    no_backpressure();
    env.rcv[o].set_delay(6, 9);
    c0 = log.now() + 1;
    @(posedge env.ctl.clk_i);
    push_packet(ia, 2, 10, da);
    push_packet(ib, 2, 10, db);
    finish_phase(c0, $sformatf("one output VC from inputs %0d and %0d to %0d", ia, ib, o));
    c0 = log.now() + 1;
    @(posedge env.ctl.clk_i);
    push_packet(ia, 0, 10, da);
    push_packet(ib, 1, 10, db);
    push_packet(ia, 2, 4, da);
    finish_phase(c0, $sformatf("three VCs of output %0d", o));
  endtask

  task gen(int unsigned p, int unsigned v, int npkts);
    int sent;
    int dst;
    sent = 0;
    while (sent < npkts) begin
      @(posedge env.ctl.clk_i);
      if (env.drv[p].queue[v].size() > 8) continue;
      if ($urandom_range(99) < 30) continue;
      dst = routable_dst(p);
      if (dst >= 0) push_packet(p, v, $urandom_range(8, 1), dst);
      sent++;
    end
    running--;
  endtask

  task random_traffic(int npkts, string where);
    longint unsigned c0;
    running = 0;
    c0      = log.now() + 1;
    @(posedge env.ctl.clk_i);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!env.port_en[p]) continue;
      for (int v = 0; v < NumVc; v++) begin
        automatic int pp = p;
        automatic int vv = v;
        running++;
        fork
          gen(pp, vv, npkts);
        join_none
      end
    end
    while (running > 0) @(posedge env.ctl.clk_i);
    finish_phase(c0, where);
  endtask

  task run();
    clear_expect();
    log.start();
    env.wait_cycles(4);
    lone_packets();
    credit_stalls();
    shared_output();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      env.rcv[p].set_delay(0, $urandom_range(4));
      env.drv[p].idle_pct = $urandom_range(50);
    end
    random_traffic(60, "random traffic with backpressure");
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      env.rcv[p].set_delay(2, 8);
      env.drv[p].idle_pct = 0;
    end
    random_traffic(30, "saturating traffic");
    errors += log.errors;
    $display("%s: performance events checked in every cycle, %0d mismatches", name, log.errors);
  endtask

endclass
