// ori_top_base_test: base of the top-level tests. run() builds the environment from the
// configuration object, starts the agents, applies the power-on reset, runs the driver's
// bring-up over DPI (identification, configuration readback, up-down tables where the fabric
// has them, address map programming), then the test's body(), and ends with the
// scoreboard's and the agents' final checks and "TEST PASSED" or "TEST FAILED".
class ori_top_base_test;

  string       name;
  ori_top_cfg  cfg;
  ori_top_env  env;
  int unsigned errors;

  function new(string name, ori_top_cfg cfg);
    this.name = name;
    this.cfg  = cfg;
    errors    = 0;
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

  task drain(int unsigned max_cycles);
    bit ok;
    env.drain(max_cycles, ok);
    if (!ok) errors++;
  endtask

  task run();
    bit pass;
    configure();
    env = new(cfg);
    env.start();
    env.power_on_reset();
    env.bringup();
    body();
    pass = env.final_check() && (errors == 0);
    $display("%0t %s: %0d NoC cycles", $time, name, env.ctl.cycle);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endclass
