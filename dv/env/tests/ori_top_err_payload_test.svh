// ori_top_err_payload_test: uncorrectable payload errors in a W and in an R packet
// (top_err_payload_edge, top_err_payload_hub). Every flip is armed through the driver at the
// injection site before the replay buffer (INJ_CTRL[4]; reliability document): with the link
// layer (edge fabric) the flit enters the link to the NI damaged, the sender marks it and the
// NI ejection port takes the egress error path below (link document, "Errors that enter the
// link"), with no link event, retry or replay (the error scoreboard asks the model's link pair
// and reads every link counter at the end); without it (hub) the site is the output link
// register, with the same events.
//   W: the subordinate of SI s withholds WREADY; a 16-beat write W0 fills the SI's W buffer,
//      a second 16-beat write W1 of another ID waits in the network with its head and the
//      first ni_depth - 1 beats in the NI flit port's ejection buffer. A next-flit double-bit
//      payload flip is armed on VC1 at router s's Local output, then WREADY is released: the
//      flit it hits is beat ni_depth - 1 of W1. Checks: W0 OKAY; W1 answered SLVERR; the
//      subordinate saw W1 with WSTRB 0 on exactly that beat and the manager's data and
//      strobes on every other beat; ErrPlUncorr captured at router s, log port 5 (NI), VC1,
//      with the predicted syndrome, SrcID = the MI's router, DestID = s, read by the
//      interrupt service; the error counted once there and nowhere else.
//   R: manager m keeps 16-beat reads outstanding from every AXI4 SI, so R packets stream
//      back to back through router m's Local output; a next-flit double-bit payload flip is
//      armed on VC0 there. Checks: exactly one read affected; when the flipped flit is a beat
//      (the common case), that read has exactly one beat SLVERR and every other beat OKAY
//      with its data; when it is an R head (unattributable), the read is answered SLVERR by
//      the timeout. Repeated (at most 6 times) until the beat case occurred. The capture:
//      ErrPlUncorr at router m, log port 5, VC0, predicted syndrome, DestID m and the SrcID
//      of the SI that answered the affected read.
class ori_top_err_payload_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.partial_pct = 0;
    cfg.narrow_pct  = 0;
  endfunction

  // The first AXI4 SI at or after router r.
  function int unsigned axi4_si(int unsigned r);
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (!cfg.si_lite[s] && cfg.si_router[s] >= r) return s;
    end
    return 0;
  endfunction

  task w_case();
    int unsigned                m;
    int unsigned                s;
    int unsigned                sr;
    int unsigned                hit;
    ori_axi_item                w0;
    ori_axi_item                w1;
    ori_axi_item                seen;
    ori_top_inj                 x;
    int                         v;
    bit          [MaxDataW-1:0] data_mask;
    bit          [MaxStrbW-1:0] strb_mask;
    data_mask              = (MaxDataW'(1) << cfg.data_w) - 1;
    strb_mask              = (MaxStrbW'(1) << (cfg.data_w / 8)) - 1;
    m                      = 0;
    s                      = axi4_si(cfg.num_routers / 2);
    sr                     = cfg.si_router[s];
    env.sb.keep_si_items   = 1'b1;
    env.sub[s].w_ready_pct = 0;
    w0                     = incr_to(m, s, 1, 1'b1, 15);
    w1                     = incr_to(m, s, 2, 1'b1, 15);
    env.send(m, w0);
    repeat (400) @(posedge env.ctl.clk_noc);
    env.send(m, w1);
    repeat (1200) @(posedge env.ctl.clk_noc);
    x = env.esb.make(sr, 0, 1, 1'b0, 1'b1, env.esb.rand_mask(cfg.flit.pl_cw_w, 1'b1), 1'b1);
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    env.sub[s].w_ready_pct = 100;
    wait_done(w1, 200000);
    drain(200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) fail("W case: the injection never fired");
    else env.esb.on_fire(x, env.ctl.cycle);
    if (w0.resp.size() != 1 || w0.resp[0] != ori_pkg::AxiRespOkay) fail("W case: W0 not OKAY");
    if (w1.resp.size() != 1 || w1.resp[0] != ori_pkg::AxiRespSlverr) fail("W case: W1 not SLVERR");
    hit  = cfg.flit.ni_depth - 1;
    seen = null;
    foreach (env.sb.si_items[s][i]) begin
      if (env.sb.si_items[s][i].is_write && env.sb.si_items[s][i].addr == w1.addr)
        seen = env.sb.si_items[s][i];
    end
    if (seen == null || seen.wstrb.size() != 16) begin
      fail("W case: the subordinate did not see W1 with 16 beats");
    end else begin
      for (int unsigned k = 0; k < 16; k++) begin
        if (k == hit && seen.wstrb[k] != '0)
          fail($sformatf("W case: beat %0d written with WSTRB 0x%0h, expected 0", k, seen.wstrb[k]
               ));
        if (k != hit && ((seen.wstrb[k] ^ w1.wstrb[k]) & strb_mask) != 0 ||
            k != hit && ((seen.wdata[k] ^ w1.wdata[k]) & data_mask) != 0)
          fail($sformatf("W case: beat %0d differs from the manager's", k));
      end
    end
    wait_captured(x);
    if (!x.captured)
      fail("W case: the capture read by the interrupt service is not the prediction");
    $display("%0t PAYLOAD W: %s, beat %0d written with WSTRB 0, captured %0d", $time, x.sprint(),
             hit, x.captured);
    env.sb.keep_si_items = 1'b0;
  endtask

  // One R trial; 1 when the flipped flit was a beat.
  task automatic r_trial(int unsigned n, output bit beat_case);
    int unsigned m;
    int unsigned mr;
    ori_axi_item rd    [$];
    ori_top_inj  x;
    int          v;
    int unsigned n_err;
    int unsigned n_aff;
    bit          stop;
    m         = 0;
    mr        = cfg.mi_router[m];
    stop      = 1'b0;
    beat_case = 1'b0;
    fork
      begin
        int unsigned k;
        k = 0;
        while (!stop) begin
          for (int unsigned s = 0; s < cfg.num_si && !stop; s++) begin
            if (cfg.si_lite[s]) continue;
            while (env.queued(m) >= 16 && !stop) @(posedge env.ctl.clk_noc);
            rd.push_back(incr_to(m, s, k % 8, 1'b0, 15, 64'((k / 8) % 32) * 128));
            env.send(m, rd[$]);
            k++;
          end
        end
      end
      begin
        // A random start: with the arm now a few window transfers, a fixed start lands at the
        // same point of the R stream in every trial (seen: the R head each time).
        repeat (1500 + $urandom_range(1800)) @(posedge env.ctl.clk_noc);
        x = env.esb.make(mr, 0, 0, 1'b0, 1'b1, env.esb.rand_mask(cfg.flit.pl_cw_w, 1'b1), 1'b1);
        env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
        repeat (1500) @(posedge env.ctl.clk_noc);
        stop = 1'b1;
      end
    join
    drain(200000);
    env.drv.inj_ctrl(x.router, x.port, v);
    if ((v & 1) != 0) begin
      fail("R case: the injection never fired");
      return;
    end
    env.esb.on_fire(x, env.ctl.cycle);
    n_aff = 0;
    foreach (rd[i]) begin
      n_err = 0;
      foreach (rd[i].resp[k]) if (rd[i].resp[k] != ori_pkg::AxiRespOkay) n_err++;
      if (n_err == 0) continue;
      n_aff++;
      beat_case = (n_err == 1);
      $display("%0t PAYLOAD R trial %0d: %s has %0d SLVERR beats", $time, n, rd[i].sprint(), n_err);
      if (n_err != 1 && n_err != rd[i].beats()) fail("R case: neither one beat nor a timeout");
    end
    if (n_aff != 1) fail($sformatf("R case: %0d reads affected, expected 1", n_aff));
    wait_captured(x);
    if (!x.captured)
      fail("R case: the capture read by the interrupt service is not the prediction");
  endtask

  virtual task body();
    bit beat_case;
    env.drv.timeout_setup(1024, 7);
    env.esb.expect_timeouts();
    w_case();
    for (int unsigned n = 0; n < 6; n++) begin
      r_trial(n, beat_case);
      if (beat_case) break;
    end
    if (!beat_case) fail("R case: no trial flipped an R beat");
  endtask

endclass
