// ori_mi_directed_test: directed MI scenarios, each checked by the scoreboard and by explicit
// expectations here:
//   shapes: every length 1..16 of INCR and FIXED, every WRAP length, every size, full and
//     partial strobes, written and read;
//   edges: single-beat reads and writes at the first and last byte of every region and of the
//     unmapped space around it (base - 1, base, limit, limit + 1);
//   illegal: each legality rule broken, read and write, answered SLVERR locally;
//   stall: a same-ID request to another destination does not reach the network while the
//     first is unanswered;
//   decerr_order: a DECERR after an unanswered same-ID write is held back until that write's B;
//   outstanding: with the emulator holding every response, exactly Cfg.mi_outstanding requests
//     reach the network;
//   w_before_aw: a whole burst's W beats are accepted before its AW is presented.
class ori_mi_directed_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  virtual task run();
    reset();
    env.set_pressure(100);
    shapes();
    edges();
    if (!env.lite) illegal();
    stall();
    decerr_order();
    outstanding();
    w_before_aw();
    final_checks();
  endtask

  function ori_axi_item item(bit is_write, bit [7:0] id, bit [63:0] addr, int len, int size,
                             int burst);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = id;
    it.addr     = addr;
    it.len      = 8'(len);
    it.size     = 3'(size);
    it.burst    = 2'(burst);
    it.cache    = 4'($urandom());
    it.prot     = 3'($urandom());
    it.qos      = 4'($urandom());
    it.user     = '0;
    if (env.lite) begin
      // AXI4-Lite: one full-width beat, no ID.
      it.id    = '0;
      it.len   = 8'd0;
      it.size  = 3'($clog2(env.cfg.axi_data_w / 8));
      it.burst = ori_pkg::AxiBurstIncr;
      it.addr &= ~64'(env.cfg.axi_data_w / 8 - 1);
    end
    return it;
  endfunction

  task shapes();
    ori_axi_item        it;
    int unsigned        max_size;
    bit          [63:0] a;
    max_size = $clog2(env.cfg.axi_data_w / 8);
    use_mapped_windows();
    for (int burst = 0; burst < 3; burst++) begin
      for (int len = 0; len < 16; len++) begin
        if (burst == ori_pkg::AxiBurstWrap && !(len inside {1, 3, 7, 15})) continue;
        for (int size = 0; size <= int'(max_size); size++) begin
          for (int part = 0; part < 2; part++) begin
            if (env.lite && (len > 0 || size != int'(max_size) || burst != 1)) continue;
            a = env.mgr.pick_addr() & ~64'hFFF;
            a |= 64'($urandom_range(255)) << size;
            if (burst == ori_pkg::AxiBurstIncr) a = (a & ~64'hFFF) | 64'($urandom_range(7) << size);
            it = item(1'b1, 8'($urandom_range(env.lite ? 0 : 3)), a, len, size, burst);
            env.mgr.fill_beats(it, part == 1);
            env.mgr.send(it);
            env.mgr.send(item(1'b0, it.id, a, len, size, burst));
          end
        end
      end
    end
    drain("shapes");
  endtask

  task edges();
    bit [63:0] base;
    bit [63:0] limit;
    bit [63:0] a     [$];
    for (int i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 3) != 1) continue;
      base  = 64'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 0));
      limit = 64'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 1));
      a.delete();
      if (base > 0) a.push_back(base - 1);
      a.push_back(base);
      a.push_back(limit);
      if (limit + 1 < (64'(1) << env.cfg.axi_addr_w)) a.push_back(limit + 1);
      foreach (a[k]) begin
        ori_axi_item it;
        it = item(1'b1, 8'(k), a[k], 0, 0, 1);
        env.mgr.fill_beats(it, 1'b0);
        env.mgr.send(it);
        env.mgr.send(item(1'b0, 8'(k), a[k], 0, 0, 1));
      end
    end
    drain("region edges");
  endtask

  task illegal();
    for (int i = 0; i < 40; i++) env.mgr.send(make(i % 2, 2));
    drain("illegal bursts");
  endtask

  // Holds every response while traffic is offered; n requests must reach the network.
  task expect_network(string what, int unsigned n);
    int unsigned quiet;
    int unsigned last;
    quiet = 0;
    last  = env.n_req();
    while (quiet < 300) begin
      @(posedge ctl.clk_i);
      if (env.n_req() != last) quiet = 0;
      else quiet++;
      last = env.n_req();
    end
    if (env.n_req() != n) begin
      fail($sformatf(
           "%s: %0d requests reached the network while responses were held, expected %0d",
           what,
           env.n_req(),
           n
           ));
    end
  endtask

  task stall();
    ori_axi_item        first;
    ori_axi_item        second;
    bit          [63:0] a0;
    bit          [63:0] a1;
    int                 d0;
    int                 d1;
    a0 = ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 0, 0) + 64'h100;
    a1 = ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 1, 0) + 64'h100;
    d0 = ori_model_axi_dpi_pkg::ori_model_axi_expect(env.cfg_idx, longint'(a0), 3, 2, 1, 0);
    d1 = ori_model_axi_dpi_pkg::ori_model_axi_expect(env.cfg_idx, longint'(a1), 3, 2, 1, 0);
    if (d0 == d1 || d0 < 0 || d1 < 0) fail("stall: regions 0 and 1 do not map to two nodes");
    for (int dir = 0; dir < 2; dir++) begin
      env.reset_counts();
      env.emu.hold = 1'b1;
      first        = item(dir == 0, 8'd5, a0, 3, $clog2(env.cfg.axi_data_w / 8), 1);
      second       = item(dir == 0, 8'd5, a1, 3, $clog2(env.cfg.axi_data_w / 8), 1);
      env.mgr.send(first);
      env.mgr.send(second);
      expect_network(dir == 0 ? "stall (writes)" : "stall (reads)", 1);
      env.emu.hold = 1'b0;
      drain("stall");
      if (!(first.done && second.done && first.t_done < second.t_done)) begin
        fail("stall: same-ID transactions did not complete in order");
      end
    end
  endtask

  task decerr_order();
    ori_axi_item first;
    ori_axi_item second;
    env.reset_counts();
    env.emu.hold = 1'b1;
    first = item(
        1'b1,
        8'd9,
        ori_model_axi_dpi_pkg::ori_model_axi_region(
            env.cfg_idx, 0, 0
        ),
        0,
        $clog2(
            env.cfg.axi_data_w / 8
        ),
        1
    );
    second = item(1'b1, 8'd9, 64'hF000_0000, 1, $clog2(env.cfg.axi_data_w / 8), 1);
    env.mgr.send(first);
    env.mgr.send(second);
    cycles(300);
    if (second.done) fail("decerr_order: DECERR answered before the earlier same-ID write");
    env.emu.hold = 1'b0;
    drain("decerr_order");
    // A read to the unmapped space after an unanswered same-ID read.
    env.emu.hold = 1'b1;
    first = item(
        1'b0,
        8'd9,
        ori_model_axi_dpi_pkg::ori_model_axi_region(
            env.cfg_idx, 0, 0
        ),
        7,
        $clog2(
            env.cfg.axi_data_w / 8
        ),
        1
    );
    second = item(1'b0, 8'd9, 64'hF000_0000, 5, $clog2(env.cfg.axi_data_w / 8), 1);
    env.mgr.send(first);
    env.mgr.send(second);
    cycles(300);
    if (second.done || second.rdata.size() != 0) begin
      fail("decerr_order: DECERR read data before the earlier same-ID read");
    end
    env.emu.hold = 1'b0;
    drain("decerr_order");
  endtask

  task outstanding();
    env.reset_counts();
    env.emu.hold            = 1'b1;
    env.mgr.max_outstanding = 64;
    // One destination, so that no same-ID request stalls for another destination.
    env.mgr.addr_base.delete();
    env.mgr.addr_span.delete();
    env.mgr.addr_base.push_back(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 0, 0));
    env.mgr.addr_span.push_back(64'h1_0000);
    for (int i = 0; i < 24; i++) begin
      ori_axi_item it;
      it    = env.mgr.rand_burst(i % 3 != 0);
      it.id = env.lite ? '0 : MaxIdW'(i % 16);
      env.mgr.send(it);
    end
    expect_network("outstanding", env.cfg.mi_outstanding);
    $display("RESULT %s_outstanding_max %0d transactions target == %0d", env.result_prefix,
             env.n_req(), env.cfg.mi_outstanding);
    env.emu.hold = 1'b0;
    drain("outstanding");
    env.mgr.max_outstanding = 16;
  endtask

  task w_before_aw();
    ori_axi_item it;
    int unsigned w_taken;
    env.mgr.w_before_aw  = 1'b1;
    env.mgr.aw_valid_pct = 0;
    use_mapped_windows();
    it = item(
        1'b1,
        8'd2,
        env.mgr.pick_addr() & ~64'hFFF,
        env.lite ? 0 : 15,
        $clog2(
            env.cfg.axi_data_w / 8
        ),
        1
    );
    env.mgr.send(it);
    cycles(100);
    w_taken = env.mgr.w_beat + (it.w_done ? it.w_beats : 0);
    if (w_taken != it.beats()) begin
      fail($sformatf("w_before_aw: %0d of %0d W beats accepted before the AW", w_taken, it.beats()
           ));
    end
    env.mgr.aw_valid_pct = 100;
    drain("w_before_aw");
    env.mgr.w_before_aw = 1'b0;
  endtask

endclass
