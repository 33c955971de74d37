// ori_top_saturate_test: the corner case "saturating all-to-all traffic on the hybrid under
// a forward-progress watchdog" on the whole ori_noc_hub (top_saturate_hub): every MI keeps
// its 16 transactions outstanding (reads and writes, every burst shape, AXI IDs 0..15) to
// every SI, zero-wait subordinates and managers that are always ready, for 1,500
// transactions per MI. The environment's watchdog fails the test when no transaction
// completes for 5,000 NoC cycles while some are open; the longest such gap is reported.
// Every response and byte is checked by the scoreboard.
class ori_top_saturate_test extends ori_top_base_test;

  function new(ori_top_cfg cfg, string name);
    super.new(name, cfg);
  endfunction

  virtual function void configure();
    cfg.txn_per_mi = 1500;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  virtual task body();
    ori_top_traffic_vseq vseq;
    int unsigned         c0;
    env.progress_limit = 5000;
    vseq               = new(env);
    vseq.cap           = 32;
    c0                 = env.ctl.cycle;
    vseq.run();
    drain(400000);
    $display("RESULT saturate_longest_gap %0d cycles target < 5000", env.max_stall);
    $display("RESULT saturate_txn_per_kcycle %0.2f target none",
             1000.0 * real'(env.sb.n_txn) / real'(env.ctl.cycle - c0));
  endtask

endclass
