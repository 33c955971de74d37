// ori_top_err_header_test: uncorrectable headers (top_err_header_edge, top_err_header_hub),
// while the other managers run random traffic to the SIs the test does not use.
//   A: a next-flit double-bit header flip armed on VC2 at the NI injection port of MI m;
//      read R1 then read R2 of another ID from m to SI s. R1's AR head is discarded at router
//      m's Local input and drained to its tail, so R2's AR right behind it is the next
//      packet processed: R2 completes OKAY with its data; R1 is lost and answered as the
//      AXI interface specification says (SLVERR, by the MI timeout); the capture at router m
//      (log port 0, VC2, header syndrome of the mask, IDs as received) is the prediction.
//   B, the corner case "an uncorrectable header while the same input's previous packet is
//      still leaving": the subordinate of SI s2 withholds WREADY and manager m2 sends 16-beat
//      writes to it until a previous packet sits in router m2's Local input VC1 buffer (VC
//      occupancy probe); then a double-bit header flip is armed on VC1 at m2's NI injection
//      port and a single-beat write P2 and a 2-beat write P3 follow. P2's W head is discarded
//      at that input while the previous packet's flits are still in its buffer; WREADY is
//      released. Every write but P2 completes OKAY with its data (the previous packet intact,
//      P3 behind the drained P2 processed); P2 is answered SLVERR (its W packet lost).
// Both: the error counted once at the receiving port and nowhere else; the transactions of
// the random traffic untouched.
class ori_top_err_header_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  function int unsigned axi4_si(int unsigned r);
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (!cfg.si_lite[s] && cfg.si_router[s] >= r) return s;
    end
    return 0;
  endfunction

  task case_a(int unsigned m, int unsigned s);
    ori_axi_item r1;
    ori_axi_item r2;
    ori_top_inj  x;
    int          v;
    x = env.esb.make(cfg.mi_router[m], 5, 2, 1'b1, 1'b1,
                     env.esb.rand_mask(cfg.flit.hdr_cw_w, 1'b1));
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask);
    r1 = incr_to(m, s, 3, 1'b0, 3);
    r2 = incr_to(m, s, 4, 1'b0, 3);
    env.send(m, r1);
    env.send(m, r2);
    wait_done(r2, 100000);
    wait_done(r1, 200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) fail("A: the injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    if (r2.resp.size() == 0 || r2.resp[0] != ori_pkg::AxiRespOkay) fail("A: R2 not OKAY");
    if (r1.resp.size() == 0 || r1.resp[0] != ori_pkg::AxiRespSlverr) fail("A: R1 not SLVERR");
    wait_captured(x);
    if (!x.captured) fail("A: the capture read by the interrupt service is not the prediction");
    $display("%0t HEADER A: %s; R1 %s, R2 %s", $time, x.sprint(), r1.sprint(), r2.sprint());
  endtask

  task case_b(int unsigned m2, int unsigned s2);
    ori_axi_item wr  [$];
    ori_axi_item p2;
    ori_axi_item p3;
    ori_top_inj  x;
    int          v;
    int unsigned mr;
    int unsigned lvl;
    mr                      = cfg.mi_router[m2];
    env.sub[s2].w_ready_pct = 0;
    lvl                     = 0;
    for (int unsigned n = 0; n < 8 && lvl == 0; n++) begin
      wr.push_back(incr_to(m2, s2, n % 4, 1'b1, 15, (n / 4) * 128));
      env.send(m2, wr[$]);
      repeat (600) @(posedge env.ctl.clk_noc);
      lvl = env.cov.level(mr, 0, 1);
    end
    if (lvl == 0) fail("B: no previous packet in the input buffer");
    x = env.esb.make(mr, 5, 1, 1'b1, 1'b1, env.esb.rand_mask(cfg.flit.hdr_cw_w, 1'b1));
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask);
    p2 = incr_to(m2, s2, 5, 1'b1, 0);
    p3 = incr_to(m2, s2, 6, 1'b1, 1);
    env.send(m2, p2);
    env.send(m2, p3);
    repeat (800) @(posedge env.ctl.clk_noc);
    $display("%0t HEADER B: previous packet %0d flits in router %0d Local VC1 buffer at arm; %s",
             $time, lvl, mr, "now ");
    $display("%0t HEADER B: level now %0d", $time, env.cov.level(mr, 0, 1));
    env.sub[s2].w_ready_pct = 100;
    wait_done(p3, 200000);
    wait_done(p2, 200000);
    foreach (wr[i]) wait_done(wr[i], 200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) fail("B: the injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    foreach (wr[i]) begin
      if (wr[i].resp.size() != 1 || wr[i].resp[0] != ori_pkg::AxiRespOkay)
        fail($sformatf("B: previous write %s not OKAY", wr[i].sprint()));
    end
    if (p3.resp.size() != 1 || p3.resp[0] != ori_pkg::AxiRespOkay) fail("B: P3 not OKAY");
    if (p2.resp.size() != 1 || p2.resp[0] != ori_pkg::AxiRespSlverr) fail("B: P2 not SLVERR");
    wait_captured(x);
    if (!x.captured) fail("B: the capture read by the interrupt service is not the prediction");
    $display("%0t HEADER B: %s; P2 %s", $time, x.sprint(), p2.sprint());
  endtask

  virtual task body();
    ori_top_traffic_vseq vseq;
    int unsigned         m;
    int unsigned         s;
    int unsigned         m2;
    int unsigned         s2;
    env.drv.timeout_setup(1024, 7);
    env.esb.expect_timeouts();
    m                   = 0;
    s                   = axi4_si(cfg.num_routers / 2);
    m2                  = (cfg.num_mi > 4) ? cfg.mi_of_router(4) : 0;
    s2                  = (cfg.num_mi > 4) ? cfg.si_of_router(8) : s;
    // Background traffic: every other MI to every SI but s and s2
    vseq                = new(env);
    vseq.txn_per_mi     = 60;
    vseq.mi_active[m]   = 1'b0;
    vseq.mi_active[m2]  = 1'b0;
    vseq.si_allowed[s]  = 1'b0;
    vseq.si_allowed[s2] = 1'b0;
    fork
      vseq.run();
      begin
        case_a(m, s);
        case_b(m2, s2);
      end
    join
    drain(200000);
  endtask

endclass
