// ori_top_err_soak_test: error soak (top_err_soak_edge, top_err_soak_hub). Random traffic
// from every MI to every SI (managers always valid and ready, subordinate latency 0 to 4
// cycles, so that the run stays within the runner's time limit), at least 20,000
// transactions, while the injection sequence arms a next-flit injection every 300 NoC cycles
// (at most four armed): random link and VC, header or payload, one bit (60 %) or two (40 %)
// (with +top_inj_bins, picks whose bin of the err_class cover point has no hit yet first;
// neither soak test sets it). The MI timeout resolves lost transactions (1,024 ticks of 8
// cycles). Checks: no hang (watchdog: 20,000 cycles without a completed transaction), no
// response with wrong data, and no error response that the error scoreboard does not
// attribute to an uncorrectable injection on a link its packets cross; every fired
// uncorrectable injection explains exactly one transaction; every fired injection counted at
// its receiving router and port in its class (injected = corrected + uncorrectable per router
// and port, every counter of every present port read through the driver); every capture read
// by the interrupt service is a prediction. The reuse gap of the injection sequence avoids the
// case that the reliability specification leaves uncounted (a flit discarded before its check).
class ori_top_err_soak_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.sub_lat_max = 4;
    cfg.decerr_pct  = 2;
    cfg.slverr_pct  = 2;
    cfg.txn_per_mi  = (20000 + cfg.num_mi - 1) / cfg.num_mi;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    ori_top_inj_seq      iseq;
    env.drv.timeout_setup(1024, 7);
    env.esb.expect_timeouts();
    env.progress_limit = 20000;
    vseq               = new(env);
    iseq               = new(env);
    iseq.period        = 300;
    iseq.count         = 1000000;
    iseq.dbl_pct       = 40;
    iseq.hdr_pct       = 50;
    fork
      begin
        vseq.run();
        iseq.stop = 1'b1;
      end
      iseq.run();
    join
    drain(600000);
    iseq.finish();
    $display("RESULT soak_transactions %0d target >= 20000", env.sb.n_txn);
    if (env.sb.n_txn < 20000) fail("fewer than 20,000 transactions");
  endtask

endclass
