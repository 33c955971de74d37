// ori_mi_split_r_test: R bursts split into several packets with some of them lost (AXI network
// interface specification, "Read path"): RLAST comes from the beat count, the burst always
// gets exactly len + 1 beats, never another read's beats. Cases, each a 16-beat read split
// into 3 or 4 R packets (by response changes):
//   final lost, younger read: a same-ID read follows; its packet proves the final packet lost:
//     the first read gets its delivered beats, then SLVERR up to beat 16 with RLAST there
//     (lost_rsp), and the younger read its own beats;
//   final lost, alone: the timeout completes it the same way (timeout, limit 10 ticks of 4);
//   middle lost (3 packets), first lost, two middle lost (4 packets): the packet with last is
//     preceded by SLVERR beats of zero data so that its beats keep their positions at the end
//     (one poison_rsp for the padded packet, no lost_rsp, no timeout);
// The expected beats come from the emulator's packets and the model's padding.
class ori_mi_split_r_test extends ori_mi_base_test;

  localparam int unsigned Period = 4;
  localparam int unsigned Limit = 10;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
    quiet_events = 1'b0;
  endfunction

  function ori_axi_item split_read(int id, int off, int pkts, int lose);
    ori_axi_item it;
    it = burst(1'b0, id, region_addr(0, 64'h4000 + 64'(off) * 64'h100), 15);
    env.mgr.send(it);
    env.sb.plan_r_pkts[int'(it.serial)] = pkts;
    env.sb.plan_r_lose[int'(it.serial)] = lose;
    env.sb.plan_delay[int'(it.serial)]  = 2;
    return it;
  endfunction

  virtual task run();
    ori_axi_item a;
    ori_axi_item b;
    int unsigned s [5];
    reset();
    env.set_pressure(100);
    env.emu.lat_min = 0;
    env.emu.lat_max = 4;
    // Final packet lost, a younger same-ID read behind it.
    snapshot(s);
    env.reset_counts();
    env.emu.hold                       = 1'b1;
    a                                  = split_read(2, 0, 3, 'b100);
    env.sb.plan_expect[int'(a.serial)] = 4;
    b                                  = burst(1'b0, 2, region_addr(0, 64'h5000), 7);
    send_plan(b, 2, 0);
    wait_requests(2, "final lost");
    env.emu.hold = 1'b0;
    wait_done(a, "final lost");
    wait_done(b, "final lost, younger read");
    cycles(20);
    expect_events("final packet lost, younger read", s, 0, 0, 1, 0);
    // Final packet lost, no younger read: the timeout completes it.
    ctl.prescale      = Period - 1;
    ctl.timeout_limit = ori_pkg::TimeoutW'(Limit);
    snapshot(s);
    a                                  = split_read(3, 1, 3, 'b100);
    env.sb.plan_expect[int'(a.serial)] = 4;
    wait_done(a, "final lost alone");
    cycles(20);
    expect_events("final packet lost, alone", s, 1, 0, 0, 0);
    ctl.prescale      = 63;
    ctl.timeout_limit = ori_pkg::TimeoutW'(1000);
    // Middle, first, two middle packets lost.
    snapshot(s);
    a = split_read(4, 2, 3, 'b010);
    wait_done(a, "middle lost");
    a = split_read(4, 3, 3, 'b001);
    wait_done(a, "first lost");
    a = split_read(4, 4, 4, 'b0110);
    wait_done(a, "two middle lost");
    cycles(20);
    expect_events("middle, first, two middle lost", s, 0, 0, 0, 0, 3);
    drain("split_r");
    final_checks();
  endtask

endclass
