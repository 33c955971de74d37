// ori_top_inj_seq: error-injection sequence. Every period NoC cycles (at most max_armed
// armed at a time) it picks a link at random (a present router output port 0 .. 4, or the
// NI injection port 5 of a router with an endpoint) that the model's routes of some MI-SI
// pair use for the VC, a VC, header or payload (hdr_pct) and
// one or two bits (dbl_pct), builds the prediction (ori_top_err_sb::make) and arms a
// next-flit injection through the driver. It polls the armed ones (INJ_CTRL.arm cleared:
// fired) and tells the error scoreboard. A link and VC is not used again within reuse_gap
// cycles of its last firing, so two injections never hit one packet at one input (the case
// of a flit discarded before its check is thereby avoided). stop ends the loop; finish()
// disarms what never fired (traffic stopped: nothing can fire during the disarm).
// bin_pref (set by a test, or by the plusarg +top_inj_bins): of the random picks, those whose
// bin of the err_class cover point (class, receiving log port, VC) has no hit yet are taken
// first; after BinPrefTries picks without one, any pick is taken.
// With the link layer (cfg.link_retry) link_pct percent of the injections are single-bit
// control-wire injections of the link-layer log instead, half on the forward control codeword
// of the next flit word of a link that carries flits (valid, sequence and generation bits and
// their check bits), half on the next backward word of a link's receiver (cumulative credits,
// sequence number of the ACK or NACK, the NACK and generation bits and their check bits); a
// fired one is seen as its LINK_INJ_CTRL arm bit cleared. The reuse gap then applies per link,
// whatever the VC or the kind, so that two injections never meet on one link. pre_pct
// (plusarg +top_inj_pre_pct) percent of the flit injections are made at the site before the
// replay buffer (INJ_CTRL[4]) instead of the output link register.
class ori_top_inj_seq;

  localparam int unsigned Tries = 50;
  localparam int unsigned BinPrefTries = 40;

  ori_top_env  env;
  int unsigned period;
  int unsigned max_armed;
  int unsigned count;  // injections to arm, then stop
  int unsigned hdr_pct;
  int unsigned dbl_pct;
  int unsigned reuse_gap;
  bit          allow_ni;
  bit          bin_pref;
  int unsigned link_pct;
  int unsigned pre_pct;
  bit          stop;
  ori_top_inj  armed                                  [$];
  int unsigned last_use[bit                                [15:0]];
  int unsigned n_armed;
  int unsigned n_fired;
  int unsigned n_unfired;

  function new(ori_top_env env);
    this.env  = env;
    period    = 400;
    max_armed = 4;
    count     = 100;
    hdr_pct   = 50;
    dbl_pct   = 0;
    reuse_gap = 3000;
    allow_ni  = 1'b1;
    bin_pref  = $test$plusargs("top_inj_bins");
    link_pct  = 0;
    if (!$value$plusargs("top_inj_pre_pct=%d", pre_pct)) pre_pct = 0;
    stop      = 1'b0;
    n_armed   = 0;
    n_fired   = 0;
    n_unfired = 0;
  endfunction

  // Key of the reuse gap: (router, port, VC) of the flit injection; with the link layer the
  // link's sender (router, port), for every VC.
  function bit [15:0] use_key(int unsigned router, int unsigned port, int unsigned vc);
    return env.cfg.link_retry ? {router[7:0], port[3:0], 4'hF} : {router[7:0], port[3:0], vc[3:0]};
  endfunction

  function bit busy(int unsigned router, int unsigned port, int unsigned vc);
    bit [15:0] key;
    key = use_key(router, port, vc);
    foreach (armed[i]) begin
      if (armed[i].tx_router == router && armed[i].tx_port == port) return 1'b1;
      if (armed[i].router == router && armed[i].port == port) return 1'b1;
    end
    return last_use.exists(key) && env.ctl.cycle - last_use[key] < reuse_gap;
  endfunction

  // A control-wire injection on a random link that carries flits of some pair.
  task arm_link_random();
    ori_top_inj  x;
    int unsigned r;
    int unsigned p;
    int unsigned rx_r;
    int unsigned rx_p;
    bit          fwd;
    for (int tries = 0; tries < 50; tries++) begin
      r = $urandom_range(env.cfg.num_routers - 1);
      p = $urandom_range(allow_ni ? 5 : 4);
      if (!env.esb.link_present(r, p) || busy(r, p, 0)) continue;
      if (env.esb.n_pairs(r, p, 0) + env.esb.n_pairs(r, p, 1) + env.esb.n_pairs(r, p, 2) == 0)
        continue;
      fwd = ($urandom_range(1) == 0);
      if (fwd) begin
        x = env.esb.make_link(r, p, ori_top_inj::LinkFwd, env.esb.rand_bit(env.cfg.link_fwd_cw_w));
      end else begin
        env.esb.link_rx(r, p, rx_r, rx_p);
        x = env.esb.make_link(rx_r, rx_p, ori_top_inj::LinkBwd,
                              env.esb.rand_bit(env.cfg.link_bwd_cw_w));
      end
      arm(x);
      return;
    end
  endtask

  task arm_random();
    ori_top_inj  x;
    int unsigned r;
    int unsigned p;
    int unsigned vc;
    bit          hdr;
    bit          dbl;
    int unsigned rx_r;
    int unsigned rx_p;
    int unsigned cls;
    if (env.cfg.link_retry && $urandom_range(99) < link_pct) begin
      arm_link_random();
      return;
    end
    for (int tries = 0; tries < Tries; tries++) begin
      r  = $urandom_range(env.cfg.num_routers - 1);
      p  = $urandom_range(allow_ni ? 5 : 4);
      vc = $urandom_range(2);
      if (!env.esb.link_present(r, p) || busy(r, p, vc) || env.esb.n_pairs(r, p, vc) == 0) continue;
      hdr = ($urandom_range(99) < hdr_pct);
      dbl = ($urandom_range(99) < dbl_pct);
      if (bin_pref && tries < BinPrefTries) begin
        env.esb.link_rx(r, p, rx_r, rx_p);
        cls = (hdr ? 0 : 2) + (dbl ? 1 : 0);
        if (env.cov.ec_hits[cls][rx_p][vc] != 0) continue;
      end
      x = env.esb.make(
          r,
          p,
          vc,
          hdr,
          dbl,
          env.esb.rand_mask(
              hdr ? env.cfg.flit.hdr_cw_w : env.cfg.flit.pl_cw_w, dbl
          ),
          $urandom_range(
              99) < pre_pct
      );
      arm(x);
      return;
    end
  endtask

  task arm(ori_top_inj x);
    x.t_arm = env.ctl.cycle;
    if (x.link_kind == ori_top_inj::LinkFwd)
      env.drv.link_inj_arm(x.router, x.port, 1, x.link_mask, 0, 0);
    else if (x.link_kind == ori_top_inj::LinkBwd)
      env.drv.link_inj_arm(x.router, x.port, 0, 0, 1, x.link_mask);
    else env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask, x.pre);
    armed.push_back(x);
    n_armed++;
  endtask

  // Reads INJ_CTRL of every armed injection; a cleared arm has fired.
  task poll();
    int v;
    for (int i = armed.size() - 1; i >= 0; i--) begin
      if (armed[i].link_kind == ori_top_inj::LinkNone) begin
        env.drv.inj_ctrl(armed[i].router, armed[i].port, v);
      end else begin
        // LINK_INJ_CTRL: fwd_arm bit 0, bwd_arm bit 2; a fired one reads its arm bit 0.
        env.drv.link_inj_ctrl(armed[i].router, armed[i].port, v);
        v = (v & 5) != 0 ? 1 : 0;
      end
      if ((v & 1) == 0) begin
        env.esb.on_fire(armed[i], env.ctl.cycle);
        last_use[use_key(armed[i].tx_router, armed[i].tx_port, armed[i].vc)] = env.ctl.cycle;
        n_fired++;
        armed.delete(i);
      end
    end
  endtask

  task run();
    while (!stop && n_armed < count) begin
      repeat (period) @(posedge env.ctl.clk_noc);
      poll();
      if (armed.size() < max_armed) arm_random();
    end
  endtask

  // After the traffic drained: the last firings, then disarm the rest.
  task finish();
    poll();
    foreach (armed[i]) begin
      if (armed[i].link_kind == ori_top_inj::LinkNone)
        env.drv.inj_disarm(armed[i].router, armed[i].port);
      else env.drv.link_inj_disarm(armed[i].router, armed[i].port);
      armed[i].disarmed = 1'b1;
      n_unfired++;
    end
    armed.delete();
    $display("%0t INJECT %0d armed, %0d fired, %0d never fired (no flit of their VC came by)",
             $time, n_armed, n_fired, n_unfired);
  endtask

endclass
