// ori_net_dateline_test: every router sends across both datelines at once (torus). Each source
// takes the destination whose path, by the reference model (ori_model_dateline_dims), crosses
// both dimensions' datelines, the longest such path first; a source from which no minimal path
// crosses both (on 4x4 the routers at x == 1 or y == 1: a minimal path from there reaches at
// most coordinate 3 or 0 without the wraparound) takes the one crossing the most. All sources
// then stream rounds of 4-flit packets on every class at once to that destination for
// NET_RUN_CYCLES (default 4,000), sinks always ready for the first half and 50 percent ready
// for the second, so the dateline channels of both dimensions are loaded together; then drain,
// the quiescence check and the credit probe. The env's watchdog fails the test when no flit is
// delivered for its limit while packets are outstanding; the scoreboard checks every packet.
// The test fails when no source crosses both datelines.
class ori_net_dateline_test;

  ori_net_env  env;
  int unsigned run_cycles;
  int unsigned errors;

  function new(ori_net_env test_env);
    env        = test_env;
    run_cycles = 4000;
    errors     = 0;
    void'($value$plusargs("NET_RUN_CYCLES=%d", run_cycles));
  endfunction

  protected function void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task run();
    int unsigned dest [];
    int unsigned both;
    int unsigned sent;
    dest = new[env.num_ep];
    both = 0;
    for (int unsigned se = 0; se < env.num_ep; se++) begin
      int best_dims;
      int best_len;
      best_dims = -1;
      best_len  = -1;
      dest[se]  = (se + 1) % env.num_ep;
      for (int unsigned de = 0; de < env.num_ep; de++) begin
        int dims;
        int len;
        int bits;
        int best_bits;
        if (de == se) continue;
        dims = ori_model_dpi_pkg::ori_model_dateline_dims(int'(env.cfg_idx), int'(env.ep_node[se]),
                                                          int'(env.ep_node[de]));
        len = ori_model_dpi_pkg::ori_model_path_len(int'(env.cfg_idx), int'(env.ep_node[se]),
                                                    int'(env.ep_node[de]));
        if (dims < 0 || len <= 0) begin
          fail($sformatf(
               "reference model gives no path %0d to %0d", env.ep_node[se], env.ep_node[de]));
          continue;
        end
        bits      = (dims & 1) + ((dims >> 1) & 1);
        best_bits = (best_dims < 0) ? -1 : (best_dims & 1) + ((best_dims >> 1) & 1);
        if (bits > best_bits || (bits == best_bits && len > best_len)) begin
          best_dims = dims;
          best_len  = len;
          dest[se]  = de;
        end
      end
      if (best_dims == 3) both++;
      $display(
          "dateline test: router %0d sends to %0d, datelines crossed %s", env.ep_node[se],
          env.ep_node[dest[se]],
          best_dims == 3 ? "x and y" : (best_dims == 1 ? "x" : (best_dims == 2 ? "y" : "none")));
    end
    $display("dateline test: %0d of %0d routers send across both datelines", both, env.num_ep);
    if (both == 0) fail("no source crosses both datelines: not a torus configuration");
    sent = 0;
    env.set_ready_pct(100);
    for (int unsigned t = 0; t < run_cycles; t++) begin
      if (t == run_cycles / 2) env.set_ready_pct(50);
      for (int unsigned e = 0; e < env.num_ep; e++) begin
        for (int unsigned c = 0; c < env.NumCls; c++) begin
          if (env.src[e].queued(c) < 2) begin
            void'(env.send(e, dest[e], c, 4));
            sent++;
          end
        end
      end
      env.wait_cycles(1);
      if (env.wd_fired) break;
    end
    env.set_ready_pct(100);
    env.drain(200000, "dateline traffic");
    env.check_quiescent("dateline traffic");
    env.probe_credits("dateline traffic");
    $display("dateline test: %0d packets sent, %0d checked, %0d scoreboard errors", sent,
             env.sb.matched, env.sb.errors);
  endtask

endclass
