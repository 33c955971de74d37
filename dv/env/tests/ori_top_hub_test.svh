// ori_top_hub_test: the sensor-hub fabric. The bring-up has the driver compute the up-down
// tables from the configuration registers and the endpoint table, load them through the
// status chain and verify them (read-back and parity-error bit); the test then compares every
// entry the driver computed with the C++ model's table, runs the driver's verification once
// more, and sends random traffic from all three MIs (the AXI4-Lite MI at router 5 included)
// to all three SIs (the AXI4-Lite SI at router 3 included) with random backpressure, DECERR
// and SLVERR requests.
class ori_top_hub_test extends ori_top_random_test;

  function new(ori_top_cfg cfg);
    super.new(cfg, "top_hub");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.txn_per_mi = 150;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
  endfunction

  virtual task body();
    int          rc;
    int          outs  [4];
    int          drv;
    int          mdl;
    int unsigned diffs;
    diffs = 0;
    if (ori_model_check_tables(cfg.model_cfg) != 1) fail("model tables fail their legality check");
    for (int r = 0; r < int'(cfg.num_routers); r++) begin
      for (int d = 0; d < int'(cfg.num_routers); d++) begin
        for (int p = 0; p < 2; p++) begin
          drv = ori_drv_table_entry(r, d, p);
          mdl = ori_model_table_entry(cfg.model_cfg, r, d, p);
          // An invalid entry compares by its valid bit only.
          if (drv < 0 || (mdl[3] != drv[3]) || (mdl[3] && mdl[2:0] != drv[2:0])) begin
            if (diffs < 8) begin
              fail($sformatf(
                   "table router %0d dst %0d phase %0d: driver %0h model %0h", r, d, p, drv, mdl));
            end
            diffs++;
          end
        end
      end
    end
    $display("%0t HUB tables: %0d entries compared with the model, %0d differ", $time,
             cfg.num_routers * cfg.num_routers * 2, diffs);
    env.drv_call(OriDrvCmdUpdownVerify, 0, 0, 0, 0, 0, 0, rc, outs);
    if (rc != 0) fail($sformatf("driver table verification: %s (%0d)", ori_drv_strerror(rc), rc));
    super.body();
  endtask

endclass
