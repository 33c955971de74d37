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
    stop      = 1'b0;
    n_armed   = 0;
    n_fired   = 0;
    n_unfired = 0;
  endfunction

  function bit busy(int unsigned router, int unsigned port, int unsigned vc);
    bit [15:0] key;
    key = {router[7:0], port[3:0], vc[3:0]};
    foreach (armed[i]) if (armed[i].router == router && armed[i].port == port) return 1'b1;
    return last_use.exists(key) && env.ctl.cycle - last_use[key] < reuse_gap;
  endfunction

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
              hdr ? env.cfg.flit.hdr_cw_w : env.cfg.flit.pl_cw_w, dbl)
      );
      arm(x);
      return;
    end
  endtask

  task arm(ori_top_inj x);
    x.t_arm = env.ctl.cycle;
    env.drv.inj_arm(x.router, x.port, x.vc, 1'b0, x.hdr_mask, x.pl_mask);
    armed.push_back(x);
    n_armed++;
  endtask

  // Reads INJ_CTRL of every armed injection; a cleared arm has fired.
  task poll();
    int v;
    for (int i = armed.size() - 1; i >= 0; i--) begin
      env.drv.inj_ctrl(armed[i].router, armed[i].port, v);
      if ((v & 1) == 0) begin
        env.esb.on_fire(armed[i], env.ctl.cycle);
        last_use[{armed[i].router[7:0], armed[i].port[3:0], armed[i].vc[3:0]}] = env.ctl.cycle;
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
      env.drv.inj_disarm(armed[i].router, armed[i].port);
      armed[i].disarmed = 1'b1;
      n_unfired++;
    end
    armed.delete();
    $display("%0t INJECT %0d armed, %0d fired, %0d never fired (no flit of their VC came by)",
             $time, n_armed, n_fired, n_unfired);
  endtask

endclass
