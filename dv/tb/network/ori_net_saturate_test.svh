// ori_net_saturate_test: saturating all-to-all traffic. Every source keeps at least backlog
// packets queued per class (random destination, 1 to max_len flits) for run_cycles, so the
// network runs at its limit; the sinks are always ready for the first half and take with 70
// percent probability in the second. The env's watchdog fails the test if no flit is
// delivered for wd_limit (2,000) cycles while packets are outstanding. Then drain, the
// quiescence check and the credit probe of every endpoint pair.
class ori_net_saturate_test;

  ori_net_env  env;
  int unsigned run_cycles;
  int unsigned backlog;
  int unsigned max_len;

  function new(ori_net_env test_env);
    env        = test_env;
    run_cycles = 20000;
    backlog    = 3;
    max_len    = 8;
    void'($value$plusargs("NET_RUN_CYCLES=%d", run_cycles));
  endfunction

  task run();
    int unsigned delivered0;
    delivered0 = 0;
    env.set_ready_pct(100);
    for (int unsigned t = 0; t < run_cycles; t++) begin
      if (t == run_cycles / 2) env.set_ready_pct(70);
      for (int unsigned e = 0; e < env.num_ep; e++) begin
        for (int unsigned c = 0; c < env.NumCls; c++) begin
          while (env.src[e].queued(c) < backlog) begin
              void'(env.send(e, env.random_dest(e), c, $urandom_range(1, max_len)));
              end
        end
      end
      if (t == 1000) delivered0 = total_rx_flits();
      env.wait_cycles(1);
      if (env.wd_fired) break;
    end
    $display("saturation: %0d flits delivered in %0d cycles after warm-up (%0.3f flits/node/cycle)",
             total_rx_flits() - delivered0, run_cycles - 1000,
             real'(total_rx_flits() - delivered0) / real'((run_cycles - 1000) * env.num_ep));
    env.set_ready_pct(100);
    env.drain(200000, "saturating traffic");
    env.check_quiescent("saturating traffic");
    env.probe_credits("saturating traffic");
    $display("saturate test: %0d packets checked, %0d scoreboard errors", env.sb.matched,
             env.sb.errors);
  endtask

  function int unsigned total_rx_flits();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < env.num_ep; e++) count += env.snk[e].rx_flits;
    return count;
  endfunction

endclass
