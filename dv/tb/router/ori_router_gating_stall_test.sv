// ori_router_gating_stall_test: the router's clock gate while packets wait for credits (router
// specification, "Clock gating": active while a VC buffer is occupied, an output VC is held or
// an input VC is in Active, so the gate stays open while a packet is inside the router). Gating
// on; four bursts of random traffic into outputs whose receivers hold every flit 12 to 40
// cycles, so packets wait for credits with no flit or credit on any link for many cycles,
// separated by idle gaps; the gate is checked against its definition in every cycle
// (ori_router_wire_log), with the scoreboard and the performance events as in
// router_perf_gating_*.
class ori_router_gating_stall_test extends ori_router_gating_test;

  function new(ori_router_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  task run();
    longint unsigned c0;
    longint unsigned g;
    clear_expect();
    log.start();
    env.ctl.clkgate_en <= 1'b1;
    c0 = log.now() + 1;
    for (int burst = 0; burst < 4; burst++) begin
      for (int p = 0; p < ori_pkg::NumPorts; p++) begin
        env.rcv[p].set_delay(12, 40);
        env.drv[p].idle_pct = $urandom_range(60);
      end
      random_traffic(4, $sformatf("credit-stalled burst %0d", burst));
      idle_window($urandom_range(30, 5), $sformatf("idle after credit-stalled burst %0d", burst));
    end
    g = log.gated_cycles(c0, log.now() - 1);
    if (g == 0) fail("credit-stalled bursts with idle gaps: no gated cycle");
    $display("%s: %0d gated cycles in the credit-stalled bursts", name, g);
    errors += log.errors;
    $display("%s: clock gate and performance events checked in every cycle, %0d mismatches", name,
             log.errors);
  endtask

endclass
