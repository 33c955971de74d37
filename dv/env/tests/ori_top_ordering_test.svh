// ori_top_ordering_test: ordering and error corner cases on the edge fabric.
//   1. Same-ID ordering across destinations: the MI at router 2 sends reads, then writes,
//      all with one AXI ID, alternating between a slow subordinate (router 8, 60 to 80
//      cycles) and a zero-wait one (router 9); the MI must stall each request until the
//      previous one to the other destination has completed, so every response matches its
//      request (data, response, order, subordinate completion before the response).
//   2. DECERR on an unmapped address, interleaved with same-ID requests to a slow
//      subordinate: the local DECERR (R: len + 1 beats) comes after the earlier ones.
//   3. W overtaking AW across VCs: the managers at routers 3 to 6 send many reads and writes
//      to the SI at router 10, whose subordinate answers after 150 to 200 cycles, so its 16
//      outstanding reads fill and requests back up on VC2, while the manager at router 7
//      writes 16-beat bursts to the same SI (its W packets on VC1 pass its AWs held on VC2).
//      All data and responses are checked; whether a particular W packet arrived before its
//      AW is not observed.
class ori_top_ordering_test extends ori_top_base_test;

  function new(ori_top_cfg cfg);
    super.new("top_ordering_edge", cfg);
  endfunction

  virtual task body();
    int unsigned m;
    int unsigned sa;
    int unsigned sb;
    int unsigned sc;
    ori_axi_item it;
    m                   = cfg.mi_of_router(2);
    sa                  = cfg.si_of_router(8);
    sb                  = cfg.si_of_router(9);
    sc                  = cfg.si_of_router(10);
    // 1. Same ID, alternating destinations
    env.sub[sa].lat_min = 60;
    env.sub[sa].lat_max = 80;
    for (int unsigned dir = 0; dir < 2; dir++) begin
      for (int unsigned n = 0; n < 16; n++)
      env.send(m, burst_to(m, (n % 2) ? sb : sa, 5, dir == 1));
      drain(100000);
    end
    // 2. DECERR between same-ID requests to the slow subordinate
    for (int unsigned n = 0; n < 12; n++) begin
      it = (n % 3 == 1) ? burst_miss(m, 6, n % 2) : burst_to(m, sa, 6, n % 2);
      env.send(m, it);
    end
    for (int unsigned n = 0; n < 8; n++) env.send(m, burst_miss(m, $urandom_range(15), n % 2));
    drain(100000);
    env.sub[sa].lat_min = 0;
    env.sub[sa].lat_max = 0;
    // 3. Congested VC2 toward one SI while another manager writes to it
    env.sub[sc].lat_min = 150;
    env.sub[sc].lat_max = 200;
    for (int unsigned r = 3; r <= 6; r++) begin
      for (int unsigned n = 0; n < 24; n++) begin
        env.send(cfg.mi_of_router(r), burst_to(cfg.mi_of_router(r), sc, n % 16, (n % 4) == 3));
      end
    end
    for (int unsigned n = 0; n < 16; n++) begin
      it       = burst_to(cfg.mi_of_router(7), sc, n % 4, 1'b1);
      it.len   = 8'd15;
      it.burst = ori_pkg::AxiBurstIncr;
      it.size  = 3'($clog2(cfg.data_w / 8));
      it.addr  = env.window(sc, cfg.mi_of_router(7), n % 4, 1'b0) + 64'(n / 4) * 64'h80;
      env.mgr[cfg.mi_of_router(7)].fill_beats(it, n % 2);
      env.send(cfg.mi_of_router(7), it);
    end
    drain(400000);
  endtask

endclass
