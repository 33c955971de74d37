// ori_top_route_parity_test: route-table parity error on the sensor-hub fabric, injected
// through the driver (top_route_parity_hub). After the driver's bring-up the driver rewrites
// the entry (destination SI s, phase up) of the router of MI m with inverted parity. A read
// and then a write of m to s: their request packets (and the W packet) are discarded at the
// router's Local input with ErrRoute; both transactions are answered SLVERR by the MI
// timeout; the interrupt service reads the capture (kind route, log port 0, VC2, SrcID m,
// DestID s). The driver then restores the entry, verifies every table (read-back and
// parity-error bit), and a read and a write of m to s complete OKAY with their data.
class ori_top_route_parity_test extends ori_top_base_test;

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
  endtask

endclass
