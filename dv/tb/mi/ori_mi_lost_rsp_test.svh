// ori_mi_lost_rsp_test: loss detection (AXI network interface specification, "Response
// identification"). Two and three same-ID transactions are outstanding toward one destination;
// the emulator holds every response until all request packets are out, then never sends the
// planned lost ones and answers the rest (OKAY, data of their own). Patterns, for writes (lost
// B) and reads (lost R): oldest of two lost; the two oldest of three lost; the middle one of
// three lost; the oldest of three lost. A younger response proves each older one lost: the MI
// answers each lost one SLVERR at once (long before the timeout), in AXI order, with one
// lost_rsp event per lost transaction and no timeout; every other transaction gets its own
// response (the scoreboard checks the data and the model's slot and epoch rules, so a lost
// response that shifted the matching by one fails). The next transactions of the ID reuse the
// lost slots with the next epoch and complete normally.
class ori_mi_lost_rsp_test extends ori_mi_base_test;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  // pattern: bit k set = transaction k lost; n transactions.
  task case_run(bit is_write, int n, int pattern, int id);
    ori_axi_item it     [$];
    ori_axi_item nx;
    int unsigned s      [5];
    int          n_lost;
    int unsigned t0;
    n_lost = 0;
    snapshot(s);
    env.reset_counts();
    env.emu.hold = 1'b1;
    t0           = ctl.cycle;
    for (int k = 0; k < n; k++) begin
      it.push_back(burst(is_write, id, region_addr(0, 64'h1000 + 64'(k) * 64'h100), 3));
      if (pattern[k]) begin
        send_plan(it[k], -1, 4);
        n_lost++;
      end else begin
        send_plan(it[k], 2, 0);
      end
    end
    wait_requests(n, "lost_rsp");
    env.emu.hold = 1'b0;
    foreach (it[k]) wait_done(it[k], "lost_rsp", 3000);
    foreach (it[k]) begin
      if (pattern[k] && it[k].done && it[k].t_done - t0 > 2500) begin
        fail($sformatf(
             "%s: lost one answered %0d cycles after the start, not at once",
             it[k].sprint(),
             it[k].t_done - t0
             ));
      end
      if (k > 0 && it[k].done && it[k-1].done && it[k].t_first < it[k-1].t_done) begin
        fail($sformatf("%s answered before the older %s", it[k].sprint(), it[k-1].sprint()));
      end
    end
    cycles(50);
    expect_events($sformatf("%s pattern %0b of %0d", is_write ? "write" : "read", pattern, n), s, 0,
                  0, n_lost, 0);
    $display("lost_rsp: %s, %0d outstanding, lost %0b: %0d lost_rsp events",
             is_write ? "writes" : "reads", n, pattern, ctl.n_lost_rsp - s[2]);
    // The ID goes on normally.
    nx = burst(is_write, id, region_addr(0, 64'h2000), 1);
    send_plan(nx, 2, 0);
    wait_done(nx, "after the losses");
  endtask

  virtual task run();
    reset();
    env.set_pressure(100);
    env.emu.lat_min = 0;
    env.emu.lat_max = 4;
    for (int dir = 0; dir < 2; dir++) begin
      case_run(dir == 0, 2, 'b01, 3);
      case_run(dir == 0, 3, 'b011, 4);
      case_run(dir == 0, 3, 'b010, 5);
      case_run(dir == 0, 3, 'b001, 6);
    end
    drain("lost_rsp");
    if (env.sb.n_model_lost != ctl.n_lost_rsp) begin
      fail($sformatf(
           "%0d lost_rsp events, the model declared %0d transactions lost",
           ctl.n_lost_rsp,
           env.sb.n_model_lost
           ));
    end
    final_checks();
  endtask

endclass
