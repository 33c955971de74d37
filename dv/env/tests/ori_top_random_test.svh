// ori_top_random_test: constrained-random all-to-all traffic on the edge fabric: every MI
// sends to every SI (and to the region programmed at bring-up), every burst shape the manager
// agent draws, AXI IDs 0..15, a few requests to the unmapped block (DECERR) and illegal
// bursts (SLVERR), with random valid and ready on every channel of every port and random
// subordinate latency with interleaved read data.
class ori_top_random_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name = "top_random_edge");
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.set_random_backpressure();
    cfg.txn_per_mi = 120;
    cfg.decerr_pct = 3;
    cfg.slverr_pct = 3;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    vseq = new(env);
    vseq.run();
    drain(400000);
  endtask

endclass
