// tb: router bench top. One ori_router in ori_router_harness (configuration index CfgIdx of
// ori_cfg_pkg, router RouterId, link agents on all five ports, the node register port, the
// error event outputs, clock-gate and scan controls). +test=random, errors, perf or gating picks
// the test class; +clkgate sets the router's clkgate_en_i for the whole run (default 0, tests
// may change it). The harness's watchdog ends a hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter int unsigned MaxCycles = 200000
);
  import ori_router_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_tb_cfg_pkg::vc_layer_cfg(CfgIdx);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  logic clk;

  ori_router_harness #(
      .CfgIdx   (CfgIdx),
      .RouterId (RouterId),
      .MaxCycles(MaxCycles)
  ) h (
      .clk       (clk),
      .inj_i     ('0),
      .inj_fire_o()
  );

  initial begin
    ori_router_env               env;
    ori_router_random_test       rnd;
    ori_router_errors_test       err;
    ori_router_perf_test         perf;
    ori_router_gating_test       gating;
    ori_router_gating_stall_test gating_stall;
    string                       test;
    string                       name;
    int                          errors;
    if (!$value$plusargs("test=%s", test)) test = "random";
    name   = $sformatf("cfg%0d_r%0d", CfgIdx, RouterId);
    errors = 0;
    #1;
    env = new(CfgIdx, RouterId, PortEn, h.ctl, h.in_vifs, h.out_vifs);
    env.start();
    env.reset_dut(5);
    $display("tb: %s, test %s, ports %b", name, test, PortEn);
    if (test == "errors") begin
      err = new(env, name);
      err.run();
    end else if (test == "perf") begin
      perf = new(env, name);
      perf.run();
      errors += perf.errors;
    end else if (test == "gating") begin
      gating = new(env, name);
      gating.run();
      errors += gating.errors;
    end else if (test == "gating_stall") begin
      gating_stall = new(env, name);
      gating_stall.run();
      errors += gating_stall.errors;
    end else begin
      rnd = new(env, name);
      rnd.run();
    end
    errors += env.errors + env.sb.errors;
    for (int p = 0; p < NumPorts; p++) errors += env.drv[p].errors + env.rcv[p].errors;
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
