// ori_mi_base_test: common part of the MI tests: reset, waiting for the bench to drain, the
// address windows of the configuration (mapped regions and the unmapped space) and the final
// checks (nothing left in flight, no mismatch).
virtual class ori_mi_base_test;

  ori_mi_env            env;
  virtual ori_ni_ctl_if ctl;
  int unsigned          errors;
  // Event checks of ori_mi_runner: quiet_events: no discard, timeout, late_drop or lost_rsp
  // event may occur; check_counts: DECERR and protocol-error events equal the scoreboard's.
  bit                   quiet_events;
  bit                   check_counts;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    this.env     = env;
    this.ctl     = ctl;
    errors       = 0;
    quiet_events = 1'b1;
    check_counts = 1'b1;
  endfunction

  pure virtual task run();

  function void fail(string msg);
    $error("test: %s", msg);
    errors++;
  endfunction

  task cycles(int unsigned n);
    repeat (n) @(posedge ctl.clk_i);
  endtask

  task reset(int unsigned n = 5);
    ctl.rst_n <= 1'b0;
    cycles(n);
    env.clear();
    ctl.rst_n <= 1'b1;
    cycles(2);
  endtask

  // Waits until every queued transaction has completed, at most max_cycles.
  task drain(string what, int unsigned max_cycles = 200000);
    int unsigned n;
    n = 0;
    while (!env.idle() && n < max_cycles) begin
      @(posedge ctl.clk_i);
      n++;
    end
    if (!env.idle()) begin
      fail($sformatf(
           "%s: not drained after %0d cycles (manager idle %0d, %0d records open)",
           what,
           max_cycles,
           env.mgr.idle(),
           env.sb.recs.size()
           ));
    end
  endtask

  // Address windows: mapped = inside an enabled reset region of the model; unmapped = a miss.
  function void use_mapped_windows();
    env.mgr.addr_base.delete();
    env.mgr.addr_span.delete();
    for (int i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 3) == 1) begin
        // Low and high 64 KiB of each region, so that accesses meet its edges too.
        env.mgr.addr_base.push_back(64'(ori_model_axi_dpi_pkg::ori_model_axi_region(
                                    env.cfg_idx, i, 0)));
        env.mgr.addr_span.push_back(64'h1_0000);
        env.mgr.addr_base.push_back(64'(ori_model_axi_dpi_pkg::ori_model_axi_region(
                                    env.cfg_idx, i, 1)) - 64'hFFFF);
        env.mgr.addr_span.push_back(64'h1_0000);
      end
    end
  endfunction

  function void use_unmapped_window();
    env.mgr.addr_base.delete();
    env.mgr.addr_span.delete();
    env.mgr.addr_base.push_back(64'hF000_0000);
    env.mgr.addr_span.push_back(64'h0100_0000);
  endfunction

  // A random burst: kind 0 legal and mapped, 1 unmapped (DECERR), 2 illegal and mapped
  // (SLVERR), 3 legal and mapped with a misplaced WLAST (writes).
  function ori_axi_item make(bit is_write, int kind);
    ori_axi_item it;
    if (kind == 1) use_unmapped_window();
    else use_mapped_windows();
    env.mgr.gen_illegal = (kind == 2);
    it                  = env.mgr.rand_burst(is_write);
    env.mgr.gen_illegal = 1'b0;
    if (kind == 3 && is_write) begin
      if (it.len > 0 && $urandom_range(1)) it.w_beats = $urandom_range(int'(it.len), 1);
      else it.w_beats = int'(it.len) + 1 + $urandom_range(3, 1);
    end
    return it;
  endfunction

  // A full-width INCR burst of len + 1 beats (write beats filled, full strobes).
  function ori_axi_item burst(bit is_write, int id, bit [63:0] addr, int len);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = MaxIdW'(id);
    it.addr     = addr;
    it.len      = 8'(len);
    it.size     = 3'($clog2(env.cfg.axi_data_w / 8));
    it.burst    = ori_pkg::AxiBurstIncr;
    it.cache    = 4'($urandom());
    it.prot     = 3'($urandom());
    it.qos      = 4'($urandom());
    it.user     = '0;
    if (is_write) env.mgr.fill_beats(it, 1'b0);
    return it;
  endfunction

  // Address off bytes into reset region r of the model's map.
  function bit [63:0] region_addr(int r, bit [63:0] off);
    return 64'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, r, 0)) + off;
  endfunction

  // Sends it with a plan: delay -2 none, -1 lost, else cycles to the response; exp as in the
  // scoreboard (0 none).
  function void send_plan(ori_axi_item it, int delay, int exp);
    env.mgr.send(it);
    if (delay >= -1) env.sb.plan_delay[int'(it.serial)] = delay;
    if (exp > 0) env.sb.plan_expect[int'(it.serial)] = exp;
  endfunction

  task wait_done(ori_axi_item it, string what, int unsigned max_cycles = 5000);
    int unsigned n;
    n = 0;
    while (!it.done && n < max_cycles) begin
      @(posedge ctl.clk_i);
      n++;
    end
    if (!it.done) fail($sformatf("%s: %s not answered after %0d cycles", what, it.sprint(), n));
  endtask

  // Waits until the emulators have taken n request packets since their counters were reset.
  task wait_requests(int unsigned n, string what, int unsigned max_cycles = 5000);
    int unsigned k;
    k = 0;
    while (env.n_req() < n && k < max_cycles) begin
      @(posedge ctl.clk_i);
      k++;
    end
    if (env.n_req() < n) fail($sformatf("%s: %0d of %0d request packets", what, env.n_req(), n));
  endtask

  // Event count deltas since the snapshot s (timeout, late_drop, lost_rsp, discard,
  // poison_rsp) against the expected ones.
  function void snapshot(ref int unsigned s[5]);
    s[0] = ctl.n_timeout;
    s[1] = ctl.n_late_drop;
    s[2] = ctl.n_lost_rsp;
    s[3] = ctl.n_discard;
    s[4] = ctl.n_poison;
  endfunction

  function void expect_events(string what, int unsigned s[5], int to, int ld, int lr, int dc,
                              int pr = -1);
    int unsigned d[5];
    d[0] = ctl.n_timeout - s[0];
    d[1] = ctl.n_late_drop - s[1];
    d[2] = ctl.n_lost_rsp - s[2];
    d[3] = ctl.n_discard - s[3];
    d[4] = ctl.n_poison - s[4];
    if (d[0] != to || d[1] != ld || d[2] != lr || d[3] != dc || (pr >= 0 && d[4] != pr)) begin
      fail($sformatf(
           "%s: events timeout %0d late_drop %0d lost_rsp %0d discard %0d",
           what,
           d[0],
           d[1],
           d[2],
           d[3]
           ));
      fail($sformatf(
           "%s: poison_rsp %0d; expected %0d %0d %0d %0d %0d", what, d[4], to, ld, lr, dc, pr));
    end
  endfunction

  function void final_checks();
    if (!env.idle()) fail("transactions left in flight at the end");
    if (env.sb.n_checked == 0) fail("no transaction checked");
  endfunction

endclass
