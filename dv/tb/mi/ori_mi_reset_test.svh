// ori_mi_reset_test: reset under traffic. Random traffic runs with backpressure; in the middle
// of it (a random cycle, four times) the MI and the bench are reset. While reset is applied the
// MI's BVALID and RVALID (and, on its own flit port, its injection valids) must be low; after
// the last reset new traffic must complete and pass the scoreboard.
class ori_mi_reset_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    check_counts = 1'b0;
    quiet_events = 1'b0;
  endfunction

  virtual task run();
    reset();
    env.set_pressure(70);
    env.mgr.w_before_aw = 1'b1;
    env.emu.lat_max     = 30;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 60; i++)
      env.mgr.send(make($urandom_range(1), ($urandom_range(9) == 0) ? 1 : 0));
      cycles($urandom_range(400, 50));
      // Reset while transactions are in flight.
      ctl.rst_n <= 1'b0;
      @(posedge ctl.clk_i);
      #1ns;
      // The MI's response valids, and in unit mode its injection valids, are low in reset.
      if (env.axi_vif.b_valid || env.axi_vif.r_valid) begin
        fail($sformatf(
             "round %0d: BVALID %0d RVALID %0d during reset",
             round,
             env.axi_vif.b_valid,
             env.axi_vif.r_valid
             ));
      end
      if (env.emu.my_node < 0 && env.flit_vif.ej_valid != '0) begin
        fail($sformatf("round %0d: injection valid %b during reset", round, env.flit_vif.ej_valid));
      end
      cycles(4);
      env.clear();
      ctl.rst_n <= 1'b1;
      cycles(2);
    end
    // Traffic after the last reset must complete.
    for (int i = 0; i < 300; i++)
      env.mgr.send(make($urandom_range(1), ($urandom_range(9) == 0) ? 1 : 0));
    drain("traffic after reset");
    final_checks();
  endtask

endclass
