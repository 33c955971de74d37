// ori_top_err_single_test: single-bit header and payload errors on random links under random
// traffic (top_err_single_edge, top_err_single_hub). Random traffic from every MI to every SI
// with random backpressure, while the injection sequence arms next-flit single-bit flips of
// the header or payload codeword on a random present link (router output port or NI
// injection port) and VC, one link at a time per port, and polls their firing through the
// driver. Checks: every transaction as predicted with its data intact (no error is accepted,
// since a corrected error must be invisible); every fired injection counted at the port that
// corrected it, in the class header or payload corrected, and no other count anywhere
// (ERR_CNT of every present port read through the driver); no interrupt, since corrected
// errors never capture (reliability specification, "Error log node"); at least 20
// fired injections (the count fired and never fired is printed).
class ori_top_err_single_test extends ori_top_base_test;

  ori_top_inj_seq iseq;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.txn_per_mi = (cfg.num_mi > 4) ? 300 : 800;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    vseq           = new(env);
    iseq           = new(env);
    iseq.period    = 150;
    iseq.count     = 100000;
    iseq.dbl_pct   = 0;
    iseq.hdr_pct   = 50;
    iseq.max_armed = 4;
    fork
      begin
        vseq.run();
        iseq.stop = 1'b1;
      end
      iseq.run();
    join
    drain(400000);
    iseq.finish();
    if (env.irq.n_service != 0)
      fail($sformatf("%0d interrupts for corrected errors", env.irq.n_service));
    if (iseq.n_fired < 20) begin
      fail($sformatf("only %0d of %0d injections fired", iseq.n_fired, iseq.n_armed));
    end
  endtask

endclass
