// ori_top_perf_test: AXI-level figures on the edge fabric with zero-wait subordinates and
// managers that are always ready. Zero-load latency of one single-beat read and one
// single-beat write from the MI at router 0 to the SI at router 15 (address handshake to the
// response handshake, endpoint cycles). Then the MI at router 0 streams 16-beat full-width
// INCR reads, 8 outstanding, to the SI at router 15, then writes the same way: data-channel
// utilization at the endpoint clock = beats / cycles from the first to the last beat at the
// MI port. Requirement: at least 90 %.
class ori_top_perf_test extends ori_top_base_test;

  int unsigned stream_bursts = 64;

  function new(ori_top_cfg cfg);
    super.new("top_perf_edge", cfg);
  endfunction

  virtual function void configure();
    cfg.max_outstanding = 8;
    cfg.narrow_pct      = 0;
    cfg.partial_pct     = 0;
  endfunction

  function ori_axi_item stream_item(int unsigned m, int unsigned s, int unsigned n, bit is_write,
                                    int unsigned len);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = 0;
    it.addr     = env.window(s, m, 0, 1'b0) + 64'(n) * 64'(len + 1) * 64'(cfg.data_w / 8);
    it.len      = 8'(len);
    it.size     = 3'($clog2(cfg.data_w / 8));
    it.burst    = ori_pkg::AxiBurstIncr;
    if (is_write) env.mgr[m].fill_beats(it, 1'b0);
    return it;
  endfunction

  virtual task body();
    int unsigned m;
    int unsigned s;
    ori_axi_item it;
    real         util;
    m                      = cfg.mi_of_router(0);
    s                      = cfg.si_of_router(15);
    env.mgr[m].w_before_aw = 1'b1;
    // Zero-load latency
    it                     = stream_item(m, s, 0, 1'b0, 0);
    env.send(m, it);
    drain(20000);
    $display("RESULT axi_read_latency %0d cycles target none", it.t_done - it.t_addr);
    it = stream_item(m, s, 1, 1'b1, 0);
    env.send(m, it);
    drain(20000);
    $display("RESULT axi_write_latency %0d cycles target none", it.t_done - it.t_addr);
    // Read stream
    env.mon_mi[m].reset_counts();
    for (int unsigned n = 0; n < stream_bursts; n++) env.send(m, stream_item(m, s, n, 1'b0, 15));
    drain(200000);
    util = 100.0 * real'(env.mon_mi[m].n_r) /
        real'(env.mon_mi[m].last_r_cycle - env.mon_mi[m].first_r_cycle + 1);
    $display("RESULT stream_read_utilization %0.1f %% target >= 90", util);
    if (env.mon_mi[m].n_r != stream_bursts * 16) fail("read stream beat count");
    if (util < 90.0) fail($sformatf("read stream utilization %0.1f %% below 90 %%", util));
    // Write stream
    env.mon_mi[m].reset_counts();
    for (int unsigned n = 0; n < stream_bursts; n++) env.send(m, stream_item(m, s, n, 1'b1, 15));
    drain(200000);
    util = 100.0 * real'(env.mon_mi[m].n_w) /
        real'(env.mon_mi[m].last_w_cycle - env.mon_mi[m].first_w_cycle + 1);
    $display("RESULT stream_write_utilization %0.1f %% target >= 90", util);
    if (env.mon_mi[m].n_w != stream_bursts * 16) fail("write stream beat count");
    if (util < 90.0) fail($sformatf("write stream utilization %0.1f %% below 90 %%", util));
  endtask

endclass
