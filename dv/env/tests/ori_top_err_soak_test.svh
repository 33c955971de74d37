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
// With the link layer with retry (cfg.link_retry) every uncorrectable injection must end in a
// replay: no transaction may end in an error response or a timeout because of it (no timeout
// is expected), and the link counters of every present port must equal the model's
// predictions (ori_top_err_sb). +top_link_pct=n (top_link_soak_edge) makes n percent of the
// injections single-bit control-wire injections of the link-layer log (ori_top_inj_seq);
// +top_txn=n sets the transactions per manager and the minimum the test requires, and
// +top_inj_period=n the injection period.
class ori_top_err_soak_test extends ori_top_base_test;

  int unsigned min_txn;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.sub_lat_max = 4;
    cfg.decerr_pct  = 2;
    cfg.slverr_pct  = 2;
    cfg.txn_per_mi  = (20000 + cfg.num_mi - 1) / cfg.num_mi;
    min_txn         = 20000;
    if ($value$plusargs("top_txn=%d", cfg.txn_per_mi)) min_txn = cfg.txn_per_mi * cfg.num_mi;
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    ori_top_inj_seq      iseq;
    env.drv.timeout_setup(1024, 7);
    // Without the link layer a lost packet ends in an MI timeout; with it nothing is lost.
    if (!cfg.link_retry) env.esb.expect_timeouts();
    env.progress_limit = 20000;
    vseq               = new(env);
    iseq               = new(env);
    iseq.period        = 300;
    void'($value$plusargs("top_inj_period=%d", iseq.period));
    if ($value$plusargs("top_link_pct=%d", iseq.link_pct) && !cfg.link_retry) begin
      fail("+top_link_pct on a fabric without the link layer (CFG_EP.link_retry 0)");
    end
    iseq.count   = 1000000;
    iseq.dbl_pct = 40;
    iseq.hdr_pct = 50;
    fork
      begin
        vseq.run();
        iseq.stop = 1'b1;
      end
      iseq.run();
    join
    drain(600000);
    iseq.finish();
    $display("RESULT %s_transactions %0d target >= %0d", name, env.sb.n_txn, min_txn);
    if (env.sb.n_txn < min_txn) fail($sformatf("fewer than %0d transactions", min_txn));
  endtask

endclass
