// ori_top_base_test: base of the top-level tests. run() builds the environment from the
// configuration object, starts the agents, applies the power-on reset, runs the driver's
// bring-up over DPI (identification, configuration readback, up-down tables where the fabric
// has them, address map programming), enables both interrupts (so that any error the test
// did not provoke is serviced and fails in the error scoreboard; +top_clkgate_off clears
// CTRL.clkgate_en first), then the test's body(), and
// ends with the interrupt agent settled, the error scoreboard's check of every error counter
// of every present port through the driver (zero unless the test injected), the
// scoreboard's and the agents' final checks and "TEST PASSED" or "TEST FAILED".
class ori_top_base_test;

  string       name;
  ori_top_cfg  cfg;
  ori_top_env  env;
  int unsigned errors;
  bit          check_claims;  // every fired uncorrectable injection explains one transaction

  function new(string name, ori_top_cfg cfg);
    this.name    = name;
    this.cfg     = cfg;
    errors       = 0;
    check_claims = 1'b1;
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  // Knobs of the configuration object, before the environment is built.
  virtual function void configure();
  endfunction

  virtual task body();
  endtask

  // A random legal burst of manager m to SI s with AXI ID id, in the window of (s, m, id).
  function ori_axi_item burst_to(int unsigned m, int unsigned s, int unsigned id, bit is_write,
                                 bit use_alias = 1'b0);
    ori_axi_item it;
    env.mgr[m].addr_base.delete();
    env.mgr[m].addr_span.delete();
    env.mgr[m].addr_base.push_back(env.window(s, m, id, use_alias));
    env.mgr[m].addr_span.push_back(64'h4000);
    it    = env.mgr[m].rand_burst(is_write);
    it.id = MaxIdW'(cfg.mi_lite[m] ? 0 : id);
    return it;
  endfunction

  // A request of manager m to the unmapped block (answered DECERR by the MI).
  function ori_axi_item burst_miss(int unsigned m, int unsigned id, bit is_write);
    ori_axi_item it;
    env.mgr[m].addr_base.delete();
    env.mgr[m].addr_span.delete();
    env.mgr[m].addr_base.push_back(env.miss_base + 64'(m) * 64'h0100_0000);
    env.mgr[m].addr_span.push_back(64'h4000);
    it    = env.mgr[m].rand_burst(is_write);
    it.id = MaxIdW'(cfg.mi_lite[m] ? 0 : id);
    return it;
  endfunction

  // A full-width INCR burst of len + 1 beats of manager m to SI s, AXI ID id, at offset off
  // of the (s, m, id) window, random data and full strobes.
  function ori_axi_item incr_to(int unsigned m, int unsigned s, int unsigned id, bit is_write,
                                int unsigned len, int unsigned off = 0);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = MaxIdW'(cfg.mi_lite[m] ? 0 : id);
    it.len      = 8'(cfg.mi_lite[m] ? 0 : len);
    it.size     = 3'($clog2(cfg.data_w / 8));
    it.burst    = ori_pkg::AxiBurstIncr;
    it.addr     = env.window(s, m, id, 1'b0) + 64'(off);
    if (is_write) env.mgr[m].fill_beats(it, 1'b0);
    return it;
  endfunction

  // Waits until item it has completed at its manager (at most max_cycles).
  task automatic wait_done(ori_axi_item it, int unsigned max_cycles);
    int unsigned n;
    n = 0;
    while (!it.done && n < max_cycles) begin
      @(posedge env.ctl.clk_noc);
      n++;
    end
    if (!it.done) fail($sformatf("%s not completed within %0d cycles", it.sprint(), max_cycles));
  endtask

  // Waits until the interrupt service has read the capture of injection x (at most 40,000
  // cycles).
  task automatic wait_captured(ori_top_inj x);
    int unsigned n;
    n = 0;
    while (!x.captured && n < 40000) begin
      @(posedge env.ctl.clk_noc);
      n++;
    end
  endtask

  task drain(int unsigned max_cycles);
    bit ok;
    env.drain(max_cycles, ok);
    if (!ok) errors++;
  endtask

  task run();
    bit pass;
    configure();
    if ($test$plusargs("top_log")) cfg.log_txn = 1'b1;
    env = new(cfg);
    env.start();
    env.power_on_reset();
    env.bringup();
    // +top_clkgate_off: CTRL.clkgate_en cleared (every clock gate kept on), for telling a
    // clock-gating cause of a failure from others on the same build.
    if ($test$plusargs("top_clkgate_off")) begin
      int rc;
      int outs[4];
      env.drv.call(OriDrvCmdCtrlSet, 2, 0, 0, 0, 0, 0, rc, outs);
      env.drv.check(rc, "ctrl_set");
      $display("%0t CTRL.clkgate_en cleared (+top_clkgate_off)", $time);
    end
    env.drv.irq_enable(1'b1, 1'b1);
    body();
    env.irq.settle(20000);
    env.esb.final_check(check_claims);
    pass = env.final_check() && (errors == 0);
    $display("%0t %s: %0d NoC cycles", $time, name, env.ctl.cycle);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endclass
