// ori_top_w_overtake_test: the corner case "W overtaking AW across VCs" at the top level
// (top_w_overtake_edge, top_w_overtake_hub). The subordinate of SI s answers after 150 to
// 200 cycles; every MI but the writer sends reads (and some writes) to s, so its 16
// outstanding reads fill, ARs back up on VC2 and the writer's AWs wait behind them on VC2,
// while the writer's W packets on VC1 pass them. The probes on the ejection links count the
// W heads that reached s before their AW (coverage w_ahead); the test requires at least one.
// All data and responses are checked by the scoreboard.
class ori_top_w_overtake_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual task body();
    int unsigned s;
    int unsigned w;
    int unsigned mm;
    ori_axi_item it;
    s = cfg.num_si - 1;
    while (cfg.si_lite[s] && s > 0) s--;
    w = cfg.num_mi - 1;
    while (cfg.mi_lite[w] && w > 0) w--;
    env.sub[s].lat_min = 150;
    env.sub[s].lat_max = 200;
    for (int unsigned n = 0; n < 24; n++) begin
      for (int unsigned m = 0; m < cfg.num_mi; m++) begin
        if (m == w) continue;
        env.send(m, burst_to(m, s, n % 16, (n % 4) == 3));
      end
    end
    for (int unsigned n = 0; n < 16; n++) begin
      it = incr_to(w, s, n % 4, 1'b1, 15, (n / 4) * 128);
      env.send(w, it);
    end
    drain(400000);
    $display("%0t W_OVERTAKE %0d W heads reached SI %0d before their AW", $time,
             env.cov.w_ahead_hits, s);
    if (env.cov.w_ahead_hits == 0) fail("no W packet overtook its AW");
  endtask

endclass
