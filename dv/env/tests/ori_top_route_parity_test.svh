// ori_top_route_parity_test: route-table parity error on the sensor-hub fabric, injected
// through the driver (top_route_parity_hub). After the driver's bring-up the driver rewrites
// the entry (destination SI s, phase up) of the router of MI m with inverted parity. A read
// and then a write of m to s: their request packets (and the W packet) are discarded at the
// router's Local input with ErrRoute; both transactions are answered SLVERR by the MI
// timeout; the interrupt service reads the capture (kind route, log port 0, VC2, SrcID m,
// DestID s). The driver then restores the entry, verifies every table (read-back and
// parity-error bit), and a read and a write of m to s complete OKAY with their data.
// With +top_rp_sweep (top_route_parity_sweep_hub) rounds follow at other sites: for every
// input port 0 .. 4 and for VC2 (requests) and VC0 (responses), the first router on a model
// route of some MI-SI pair where a head of that VC arrives on that port (the walk of
// ori_model_route; the request direction's Local-port site is the one above). Per round the
// driver corrupts the entry (that router, the packet's destination, the port's phase from
// ori_model_in_phase); a read of the pair loses its AR (VC2) or its R (VC0) there, the MI
// timeout answers it SLVERR, the capture must be kind route at that router, port and VC with
// the packet's source and destination; the entry is restored and every table verified. At
// the end a read of every pair used completes OKAY. Sites no route reaches are printed.
class ori_top_route_parity_test extends ori_top_base_test;

  typedef struct {
    int unsigned router;
    int unsigned port;
    int unsigned vc;
    int unsigned m;
    int unsigned s;
  } rp_site_t;

  // VC of the request (2) and of the response (0) direction.
  localparam int unsigned VcOfDir[2] = '{2, 0};

  function new(ori_top_cfg cfg);
    super.new("top_route_parity_hub", cfg);
  endfunction

  virtual task body();
    int          rc;
    int          outs[4];
    int unsigned m;
    int unsigned s;
    int unsigned mr;
    int unsigned sr;
    ori_axi_item rd;
    ori_axi_item wr;
    m  = 0;
    s  = cfg.num_si - 1;
    mr = cfg.mi_router[m];
    sr = cfg.si_router[s];
    env.drv.timeout_setup(1024, 3);
    env.esb.expect_timeouts();
    env.esb.expect_route(mr, 0, 2, mr, sr);
    env.drv.route_parity_inject(mr, sr, 0, rc);
    if (rc != 0)
      fail($sformatf("driver route parity injection: %s (%0d)", ori_drv_strerror(rc), rc));
    rd = incr_to(m, s, 1, 1'b0, 3);
    env.send(m, rd);
    env.sb.force_timeout(m, rd.serial);
    wait_done(rd, 100000);
    wr = incr_to(m, s, 2, 1'b1, 3);
    env.send(m, wr);
    env.sb.force_timeout(m, wr.serial);
    wait_done(wr, 100000);
    repeat (2000) @(posedge env.ctl.clk_noc);
    if (env.esb.route_seen == 0) fail("no route error captured");
    env.drv.route_entry_restore(mr, sr, 0);
    env.drv.call(OriDrvCmdUpdownVerify, 0, 0, 0, 0, 0, 0, rc, outs);
    if (rc != 0) fail($sformatf("driver table verification: %s (%0d)", ori_drv_strerror(rc), rc));
    rd = incr_to(m, s, 1, 1'b0, 3, 256);
    wr = incr_to(m, s, 2, 1'b1, 3, 256);
    env.send(m, wr);
    drain(100000);
    env.send(m, rd);
    drain(100000);
    if ($test$plusargs("top_rp_sweep")) sweep();
  endtask

  // First site of every (input port, VC) on the model's routes, request direction's Local port
  // left out (the first round above).
  function void find_sites(ref rp_site_t sites[$]);
    bit seen[5][3];
    seen[0][2] = 1'b1;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      for (int unsigned s = 0; s < cfg.num_si; s++) begin
        foreach (VcOfDir[d]) begin
          int unsigned vc;
          int          r;
          int          in_port;
          int          dst;
          int          out;
          vc      = VcOfDir[d];
          r       = int'((vc == 2) ? cfg.mi_router[m] : cfg.si_router[s]);
          dst     = int'((vc == 2) ? cfg.si_router[s] : cfg.mi_router[m]);
          in_port = 0;
          for (int hop = 0; hop < 32; hop++) begin
            if (!seen[in_port][vc]) begin
              seen[in_port][vc] = 1'b1;
              sites.push_back('{router: r, port: in_port, vc: vc, m: m, s: s});
            end
            out = ori_model_route(cfg.model_cfg, r, in_port, dst);
            if (out <= 0) break;
            in_port = env.esb.facing(ori_model_neighbor(cfg.model_cfg, r, out), r);
            r       = ori_model_neighbor(cfg.model_cfg, r, out);
            if (in_port < 0) break;
          end
        end
      end
    end
    for (int p = 0; p < 5; p++) begin
      foreach (VcOfDir[d]) begin
        if (!seen[p][VcOfDir[d]])
          $display("ROUTE sweep: no route has a VC%0d head at a port %0d", VcOfDir[d], p);
      end
    end
  endfunction

  task sweep();
    rp_site_t    sites [$];
    int          rc;
    int          outs  [4];
    int unsigned seen0;
    int unsigned src;
    int unsigned dst;
    int unsigned phase;
    ori_axi_item rd;
    find_sites(sites);
    foreach (sites[i]) begin
      src   = (sites[i].vc == 2) ? cfg.mi_router[sites[i].m] : cfg.si_router[sites[i].s];
      dst   = (sites[i].vc == 2) ? cfg.si_router[sites[i].s] : cfg.mi_router[sites[i].m];
      phase = ori_model_in_phase(cfg.model_cfg, sites[i].router, sites[i].port);
      $display(
          "ROUTE sweep %0d: router %0d port %0d VC%0d, MI %0d to SI %0d, entry dst %0d phase %0d",
          i, sites[i].router, sites[i].port, sites[i].vc, sites[i].m, sites[i].s, dst, phase);
      seen0 = env.esb.route_seen;
      env.esb.expect_route(sites[i].router, sites[i].port, sites[i].vc, src, dst);
      env.drv.route_parity_inject(sites[i].router, dst, phase, rc);
      if (rc != 0) begin
        fail($sformatf("driver route parity injection: %s (%0d)", ori_drv_strerror(rc), rc));
      end
      rd = incr_to(sites[i].m, sites[i].s, 4 + i % 8, 1'b0, 1);
      env.send(sites[i].m, rd);
      env.sb.force_timeout(sites[i].m, rd.serial);
      wait_done(rd, 100000);
      repeat (2000) @(posedge env.ctl.clk_noc);
      if (env.esb.route_seen != seen0 + 1) begin
        fail($sformatf("sweep %0d: %0d route captures, expected 1", i, env.esb.route_seen - seen0));
      end
      env.drv.route_entry_restore(sites[i].router, dst, phase);
      env.drv.call(OriDrvCmdUpdownVerify, 0, 0, 0, 0, 0, 0, rc, outs);
      if (rc != 0) fail($sformatf("driver table verification: %s (%0d)", ori_drv_strerror(rc), rc));
    end
    foreach (sites[i]) begin
      rd = incr_to(sites[i].m, sites[i].s, 4 + i % 8, 1'b0, 1, 512);
      env.send(sites[i].m, rd);
    end
    drain(100000);
    $display("RESULT route_sweep_sites %0d sites (input port x VC2, VC0 reached by the routes)",
             sites.size());
  endtask

endclass
