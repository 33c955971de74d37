// ori_mi_rready_test: B and R independent, and a slow manager never holding VC0 (AXI network
// interface specification, "Response buffers and reservation").
//   after BVALID: the manager holds RREADY low until it has seen BVALID; 12 reads of 16 beats
//     (more than the R buffer reserves) are sent, then a write of another ID: its B must come
//     while RREADY is still low; then RREADY rises and every read completes with its data;
//   held low: RREADY low for 10,000 cycles with 24 reads of 16 beats queued. The MI's VC0
//     ejection must stay ready (no cycle with a response flit offered and not taken, in the
//     unit bench), and in the network bench the background traffic between the other
//     endpoints (sharing routers and links with the MI's responses) keeps flowing: packets
//     delivered in every 1,000-cycle window, the largest latency reported and bounded
//     (BgLatMax). RREADY then rises and everything completes.
class ori_mi_rready_test extends ori_mi_base_test;

  localparam int unsigned HoldCycles = 10000;
  localparam int unsigned BgLatMax = 400;

  int unsigned stall_cycles;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  // Unit bench: response flits offered to the MI and not taken.
  task watch_vc0();
    forever begin
      @(posedge ctl.clk_i);
      if (ctl.rst_n && env.flit_vif != null && env.flit_vif.inj_valid[ori_pkg::MsgRsp] &&
          !env.flit_vif.inj_ready[ori_pkg::MsgRsp]) begin
        stall_cycles++;
      end
    end
  endtask

  task after_bvalid();
    ori_axi_item rd[$];
    ori_axi_item w;
    int unsigned n;
    env.mgr.r_ready_pct = 0;
    for (int k = 0; k < 12; k++) begin
      rd.push_back(burst(1'b0, k % 3, region_addr(1, 64'h800 * 64'(k)), 15));
      env.mgr.send(rd[k]);
    end
    cycles(200);
    w = burst(1'b1, 9, region_addr(2, 64'h40), 3);
    env.mgr.send(w);
    n = 0;
    while (!env.axi_vif.b_valid && n < 5000) begin
      @(posedge ctl.clk_i);
      n++;
    end
    if (!env.axi_vif.b_valid) fail("after BVALID: no BVALID while RREADY is low");
    wait_done(w, "after BVALID: the write", 2000);
    foreach (rd[k]) if (rd[k].resp.size() != 0) fail("after BVALID: an R beat was taken");
    env.mgr.r_ready_pct = 100;
    foreach (rd[k]) wait_done(rd[k], "after BVALID: reads", 20000);
    $display("rready after BVALID: B after %0d cycles with RREADY low", n);
  endtask

  task held_low();
    ori_axi_item rd            [$];
    int unsigned windows_quiet;
    int unsigned win;
    stall_cycles    = 0;
    env.bg.rate_pct = 5;
    env.bg.enable   = 1'b1;
    cycles(500);
    void'(env.bg.progress());
    env.mgr.r_ready_pct = 0;
    for (int k = 0; k < 24; k++) begin
      rd.push_back(burst(1'b0, k % 4, region_addr(1, 64'h800 * 64'(k)), 15));
      env.mgr.send(rd[k]);
    end
    windows_quiet = 0;
    for (int unsigned t = 0; t < HoldCycles / 1000; t++) begin
      cycles(1000);
      win = env.bg.progress();
      if (env.bg.nodes.size() >= 2 && win == 0) windows_quiet++;
    end
    $display("rready held low %0d cycles: %0d response flits not taken by the MI", HoldCycles,
             stall_cycles);
    if (env.flit_vif != null && stall_cycles != 0) begin
      fail($sformatf("the MI held its VC0 ejection %0d cycles with RREADY low", stall_cycles));
    end
    if (env.bg.nodes.size() >= 2) begin
      $display("RESULT %s_rready_low_bg_lat_max %0d cycles target <= %0d", env.result_prefix,
               env.bg.max_lat, BgLatMax);
      $display("rready held low: background %0d packets sent, %0d received, %0d windows quiet",
               env.bg.n_sent, env.bg.n_rcvd, windows_quiet);
      if (windows_quiet != 0)
        fail($sformatf("background traffic stopped in %0d windows", windows_quiet));
      if (env.bg.max_lat > BgLatMax) fail("background latency above its bound");
    end
    env.mgr.r_ready_pct = 100;
    foreach (rd[k]) wait_done(rd[k], "held low: reads", 40000);
    env.bg.enable = 1'b0;
    cycles(500);
    if (!env.bg.idle()) fail("background traffic not delivered at the end");
  endtask

  virtual task run();
    reset();
    fork
      watch_vc0();
    join_none
    env.set_pressure(100);
    env.emu.lat_min = 0;
    env.emu.lat_max = 10;
    after_bvalid();
    held_low();
    drain("rready");
    final_checks();
  endtask

endclass
