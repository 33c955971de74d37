// ori_mi_stream_test: throughput of one manager streaming 16-beat INCR bursts of the full bus
// width with 8 outstanding against a zero-wait SI-side emulator, no backpressure. Reads: R
// beats per cycle at the AXI port over the stream. An R packet of 16 beats is 17 flits, so one
// flit per cycle at the flit port bounds the R beat rate at 16/17; the test asks for that bound
// (the unpacker moves one flit per cycle) and for the requirements' 90 % data-channel
// utilization. Writes: W flits per cycle entering the flit port over the stream (the packer
// moves one flit per cycle: target 1). Windows run from the first to the last transfer, after
// two warm-up bursts. In the network bench the AW packets (two flits each on the edge fabric)
// share the MI's injection link with the W packets, one flit per cycle in all, so there the
// figure is the W and AW flits per cycle that reach the SI over the W window.
class ori_mi_stream_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  function ori_axi_item burst16(bit is_write, int unsigned k);
    ori_axi_item it;
    int unsigned beats;
    it = new();
    it.is_write = is_write;
    it.id = '0;
    beats = env.lite ? 1 : 16;
    it.len = 8'(beats - 1);
    it.size = 3'($clog2(env.cfg.axi_data_w / 8));
    it.burst = ori_pkg::AxiBurstIncr;
    it.addr = ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 0, 0) +
        64'(k) * 64'(beats * env.cfg.axi_data_w / 8);
    if (is_write) env.mgr.fill_beats(it, 1'b0);
    return it;
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned r_beats;
    int unsigned r_first;
    int unsigned r_last;
    int unsigned w_flits;
    int unsigned link_flits;
    int unsigned w_first;
    int unsigned w_last;
    int unsigned r_warm;
    real         r_rate;
    real         w_rate;
    real         bound;
    ori_axi_item rd         [$];
    n = 64;
    reset();
    env.set_pressure(100);
    env.mgr.max_outstanding = 8;
    env.emu.lat_min         = 0;
    env.emu.lat_max         = 0;
    // Reads
    for (int unsigned k = 0; k < n; k++) begin
      rd.push_back(burst16(1'b0, k));
      env.mgr.send(rd[k]);
    end
    drain("read stream");
    r_warm  = rd[1].t_done;
    r_first = rd[2].t_first;
    r_last  = rd[n-1].t_done;
    r_beats = (n - 2) * rd[0].beats();
    r_rate  = real'(r_beats) / real'(r_last - r_first + 1);
    bound   = real'(rd[0].beats()) / real'(rd[0].beats() + 1);
    $display("RESULT %s_stream_r_beats_per_cycle %0.3f beats/cycle target >= %0.3f",
             env.result_prefix, r_rate, bound);
    $display("RESULT %s_stream_r_util %0.3f fraction target >= 0.90", env.result_prefix, r_rate);
    if (r_rate < bound - 0.0005) fail("R stream below one flit per cycle");
    if (r_warm == 0) fail("R stream: no warm-up");
    // Writes
    env.reset_counts();
    env.mon.reset_counts();
    for (int unsigned k = 0; k < n; k++) env.mgr.send(burst16(1'b1, k));
    drain("write stream");
    w_flits    = env.emu.n_inj_flits[ori_pkg::MsgWdata];
    w_first    = env.emu.first_inj_cycle[ori_pkg::MsgWdata];
    w_last     = env.emu.last_inj_cycle[ori_pkg::MsgWdata];
    link_flits = w_flits;
    if (env.emu.my_node >= 0) begin
      // Network bench: the request flits of the same window share the link.
      foreach (env.emu.req_cycles[i]) begin
        if (env.emu.req_cycles[i] >= w_first && env.emu.req_cycles[i] <= w_last) link_flits++;
      end
    end
    w_rate = real'(link_flits) / real'(w_last - w_first + 1);
    $display("write stream: %0d W flits in cycles %0d..%0d, first cycle without one %0d", w_flits,
             w_first, w_last, env.emu.first_gap_cycle[ori_pkg::MsgWdata]);
    $display("write stream: AXI W %0d beats, %0d cycles with WVALID", env.mon.n_w,
             env.mon.w_valid_cycles);
    if (env.emu.my_node >= 0) begin
      $display("RESULT %s_stream_w_aw_flits_per_cycle %0.3f flits/cycle target >= 1.000",
               env.result_prefix, w_rate);
    end else begin
      $display("RESULT %s_stream_w_flits_per_cycle %0.3f flits/cycle target >= 1.000",
               env.result_prefix, w_rate);
    end
    if (w_rate < 0.9995) fail("W stream below one flit per cycle into the flit port");
    final_checks();
  endtask

endclass
