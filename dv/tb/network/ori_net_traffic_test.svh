// ori_net_traffic_test: random traffic between all endpoint pairs on all classes.
// 1. one packet for every (source, destination, class), random length;
// 2. phases of random Bernoulli injection (rate drawn per phase and source, packets of 1 to
//    max_len flits, random class and destination), each sink's ready probability redrawn
//    every phase (from stalled-heavy to always ready);
// 3. drain, then the quiescence check and the credit probe of every endpoint pair;
// 4. reset under traffic: traffic, a reset in the middle of it, then traffic again, a drain,
//    the quiescence check and the credit probe once more.
// The scoreboard checks every packet (exactly once, intact, in order per source, destination
// and VC); the bench counts error events, of which there must be none.
class ori_net_traffic_test;

  ori_net_env  env;
  int unsigned phases;
  int unsigned phase_cycles;
  int unsigned max_len;

  function new(ori_net_env test_env);
    env          = test_env;
    phases       = 12;
    phase_cycles = 400;
    max_len      = 8;
    void'($value$plusargs("NET_PHASES=%d", phases));
    void'($value$plusargs("NET_PHASE_CYCLES=%d", phase_cycles));
  endfunction

  protected task random_phase(int unsigned cycles, bit backpressure);
    int unsigned rate_pct[$];  // packet creation chance per cycle, percent
    for (int unsigned e = 0; e < env.num_ep; e++) begin
      rate_pct.push_back($urandom_range(1, 30));
      if (backpressure) begin
        case ($urandom_range(
            3
        ))
          0:       env.snk[e].set_ready_pct(20);
          1:       env.snk[e].set_ready_pct(50);
          2:       env.snk[e].set_ready_pct(80);
          default: env.snk[e].set_ready_pct(100);
        endcase
        for (int unsigned c = 0; c < env.NumCls; c++) begin
          if ($urandom_range(7) == 0) env.snk[e].ready_pct[c] = $urandom_range(5, 100);
        end
      end else begin
        env.snk[e].set_ready_pct(100);
      end
    end
    repeat (cycles) begin
      for (int unsigned e = 0; e < env.num_ep; e++) begin
        if ($urandom_range(99) < rate_pct[e]) begin
          void'(env.send(e, env.random_dest(e), $urandom_range(env.NumCls - 1),
                         $urandom_range(1, max_len)));
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task run();
    env.set_ready_pct(60);
    for (int unsigned se = 0; se < env.num_ep; se++) begin
      for (int unsigned de = 0; de < env.num_ep; de++) begin
        for (int unsigned c = 0; c < env.NumCls; c++) begin
          if (se != de) void'(env.send(se, de, c, $urandom_range(1, max_len)));
        end
      end
    end
    for (int unsigned p = 0; p < phases; p++) random_phase(phase_cycles, 1'b1);
    env.set_ready_pct(100);
    env.drain(200000, "random traffic");
    $display("random traffic: %0d packets delivered by cycle %0d", env.sb.matched, env.now());
    env.check_quiescent("random traffic");
    env.probe_credits("random traffic");
    if (env.wd_fired) return;
    // Reset under traffic, then the network must work as from power-up.
    random_phase(phase_cycles, 1'b1);
    env.reset_under_traffic(10);
    $display("reset under traffic at cycle %0d", env.now());
    for (int unsigned p = 0; p < 3; p++) random_phase(phase_cycles, 1'b1);
    env.set_ready_pct(100);
    env.drain(200000, "traffic after reset");
    env.check_quiescent("traffic after reset");
    env.probe_credits("traffic after reset");
    $display("traffic test: %0d packets checked, %0d scoreboard errors", env.sb.matched,
             env.sb.errors);
  endtask

endclass
