// ori_top_err_single_test: single-bit header and payload errors on random links under random
// traffic (top_err_single_edge, top_err_single_hub). Random traffic from every MI to every SI
// with random backpressure, while the injection sequence arms next-flit single-bit flips of
// the header or payload codeword on a random present link (router output port or NI
// injection port) and VC, one link at a time per port (with +top_inj_bins, as
// top_err_single_hub runs, picks whose bin of the err_class cover point has no hit yet first),
// and polls their firing through the driver. The random traffic runs its txn_per_mi
// transactions per MI, and further rounds of random traffic while fewer than MinFired
// injections have been armed. When it has drained,
// every injection still armed is chased: writes of the (MI, SI) pairs whose packets of its VC
// cross its link by the model's routes (ori_model_route: request and W from MI to SI, B back),
// one at a time, each waited for, then INJ_CTRL polled, until it fired or ChaseTxn of them
// completed. A completed transaction whose packet of that VC crossed the link has taken a flit
// through it, so the injection must have fired by then. Checks: every transaction as
// predicted with its data intact (no error is accepted, since a corrected error must be
// invisible); every armed injection fired; every fired injection counted at the port that
// corrected it, in the class header or payload corrected, and no other count anywhere
// (ERR_CNT of every present port read through the driver); no interrupt, since corrected
// errors never capture (reliability specification, "Error log node"); at least MinFired
// fired injections (the count fired and never fired is printed).
class ori_top_err_single_test extends ori_top_base_test;

  localparam int unsigned MinFired = 10;
  // Transactions per still-armed injection in the chase (cycling through its pairs).
  localparam int unsigned ChaseTxn = 4;
  // Transactions per MI of one further round of random traffic, and the most rounds.
  localparam int unsigned ExtraTxn = 50;
  localparam int unsigned MaxExtraRounds = 40;

  ori_top_inj_seq iseq;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.sub_lat_max = 60;
    cfg.txn_per_mi  = (cfg.num_mi > 4) ? 300 : 800;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  // The random traffic: txn_per_mi per MI, then rounds of ExtraTxn per MI until the sequence
  // has armed MinFired injections (at most MaxExtraRounds rounds).
  task random_traffic();
    ori_top_traffic_vseq vseq;
    int unsigned         rounds;
    vseq = new(env);
    vseq.run();
    rounds = 0;
    while (iseq.n_armed < MinFired && rounds < MaxExtraRounds) begin
      vseq            = new(env);
      vseq.txn_per_mi = ExtraTxn;
      vseq.run();
      rounds++;
    end
    $display(
        "%0t SINGLE random traffic done at cycle %0d: %0d further rounds of %0d per MI, %0d armed",
        $time, env.ctl.cycle, rounds, ExtraTxn, iseq.n_armed);
  endtask

  // MI and SI indices of pair k of injection x ({source, destination} routers; the VC 0
  // response goes from the SI to the MI).
  function void pair_ends(ori_top_inj x, int unsigned k, output int m, output int s);
    bit [15:0] p;
    p = x.pairs[k%x.pairs.size()];
    if (x.vc == 0) begin
      s = cfg.si_of_router(p[15:8]);
      m = cfg.mi_of_router(p[7:0]);
    end else begin
      m = cfg.mi_of_router(p[15:8]);
      s = cfg.si_of_router(p[7:0]);
    end
  endfunction

  function bit still_armed(ori_top_inj x);
    foreach (iseq.armed[i]) if (iseq.armed[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // Traffic across the link and VC of every injection still armed (see the header).
  task chase();
    ori_top_inj  todo[$];
    ori_axi_item it;
    int          m;
    int          s;
    int unsigned n;
    todo = iseq.armed;
    foreach (todo[i]) begin
      n = 0;
      if (todo[i].pairs.size() == 0) begin
        fail($sformatf("%s: no MI-SI pair crosses its link", todo[i].sprint()));
        continue;
      end
      while (still_armed(
          todo[i]
      ) && n < ChaseTxn) begin
        pair_ends(todo[i], n, m, s);
        if (m < 0 || s < 0) begin
          fail($sformatf("%s: pair %0d has no MI or SI", todo[i].sprint(), n));
          break;
        end
        it = incr_to(m, s, 0, 1'b1, 3);
        env.send(m, it);
        wait_done(it, 20000);
        n++;
        iseq.poll();
      end
      $display("%0t SINGLE chase %s: %0d transactions, %s", $time, todo[i].sprint(), n,
               still_armed(todo[i]) ? "never fired" : "fired");
      if (still_armed(todo[i])) begin
        fail($sformatf(
             "%s never fired: %0d transactions crossing its link on its VC completed",
             todo[i].sprint(),
             n
             ));
      end
    end
  endtask

  virtual task body();
    iseq           = new(env);
    iseq.period    = 150;
    iseq.count     = 100000;
    iseq.dbl_pct   = 0;
    iseq.hdr_pct   = 50;
    iseq.max_armed = 4;
    fork
      begin
        random_traffic();
        iseq.stop = 1'b1;
      end
      iseq.run();
    join
    drain(400000);
    iseq.poll();
    chase();
    drain(400000);
    iseq.finish();
    if (env.irq.n_service != 0)
      fail($sformatf("%0d interrupts for corrected errors", env.irq.n_service));
    if (iseq.n_unfired != 0) begin
      fail($sformatf("%0d of %0d armed injections never fired", iseq.n_unfired, iseq.n_armed));
    end
    if (iseq.n_fired < MinFired) begin
      fail($sformatf("only %0d of %0d injections fired", iseq.n_fired, iseq.n_armed));
    end
  endtask

endclass
