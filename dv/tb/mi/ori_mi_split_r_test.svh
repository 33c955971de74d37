// ori_mi_split_r_test: R bursts split into several packets with some of them lost (AXI network
// interface specification, "Read path"): RLAST comes from the beat count, the burst always
// gets exactly len + 1 beats, never another read's beats, and every R packet is placed by its
// first field (the burst beat index of its first beat), so every beat keeps its own position
// and no delivered beat takes a lost packet's position. Cases, each a 16-beat read split into
// 3 to 5 R packets (by response changes; packet k starts at beat k * 16 / packets):
//   final lost, younger read: a same-ID read follows; its packet proves the final packet lost:
//     the first read gets its delivered beats, then SLVERR up to beat 16 with RLAST there
//     (lost_rsp), and the younger read its own beats;
//   final lost, alone: the timeout completes it the same way (timeout, limit 10 ticks of 4);
//   packets lost before a later packet (no lost_rsp, no timeout, one poison_rsp per padded
//     packet), each packet after a lost one preceded by SLVERR beats up to its first:
//     middle of three lost (the final packet follows), first of three lost (a non-final packet
//     follows), two middle of four lost (the final follows), middle of four lost with a
//     non-final packet after it, first and third of four lost, second and fourth of five lost,
//     two adjacent middle of five lost with a non-final packet after them.
// The expected beats come from the emulator's packets and the model's padding (scoreboard);
// on top of that, the test checks each of these reads by the plan alone: beat k of a lost
// packet is SLVERR with zero data, RLAST on beat 16 only.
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

  // The positions of lost packets, from the plan alone: SLVERR, zero data; RLAST on beat 16
  // only.
  function void check_positions(ori_axi_item it, int pkts, int lose, string what);
    int unsigned                beats;
    int unsigned                p;
    bit          [MaxDataW-1:0] dmask;
    beats = it.beats();
    dmask = (MaxDataW'(1) << env.sb.lay.data_w) - 1;
    if (it.resp.size() != beats || it.rlast.size() != beats) begin
      fail($sformatf("%s: %0d R beats, expected %0d", what, it.resp.size(), beats));
      return;
    end
    for (int unsigned k = 0; k < beats; k++) begin
      p = 0;
      for (int unsigned s = 1; s < pkts; s++) if (k >= s * beats / pkts) p = s;
      if (it.rlast[k] != (k + 1 == beats)) begin
        fail($sformatf("%s beat %0d: RLAST %0d", what, k, it.rlast[k]));
      end
      if (lose[p] && (it.resp[k] != ori_pkg::AxiRespSlverr || (it.rdata[k] & dmask) != '0)) begin
        fail($sformatf(
             "%s beat %0d (lost packet %0d): RRESP %0d RDATA %0h, expected SLVERR and zero data",
             what,
             k,
             p,
             it.resp[k],
             it.rdata[k]
             ));
      end
    end
  endfunction

  task lost_case(int id, int off, int pkts, int lose, string what);
    ori_axi_item it;
    it = split_read(id, off, pkts, lose);
    wait_done(it, what);
    check_positions(it, pkts, lose, what);
  endtask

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
    // Packets lost before a later packet of the burst: one poison_rsp per padded packet.
    snapshot(s);
    lost_case(4, 2, 3, 'b010, "middle of three lost");
    lost_case(4, 3, 3, 'b001, "first of three lost");
    lost_case(4, 4, 4, 'b0110, "two middle of four lost");
    lost_case(4, 5, 4, 'b0010, "middle of four lost, non-final packet after it");
    lost_case(4, 6, 4, 'b0101, "first and third of four lost");
    lost_case(4, 7, 5, 'b01010, "second and fourth of five lost");
    lost_case(4, 8, 5, 'b00110, "two middle of five lost, non-final packet after them");
    cycles(20);
    expect_events("packets lost before a later packet", s, 0, 0, 0, 0, 9);
    drain("split_r");
    final_checks();
  endtask

endclass
