// ori_top_irq_agent: watches irq_error_o and irq_timeout_o (ori_top_ctl_if, NoC clock). When
// either is high it calls the driver's interrupt service (ori_top_drv::service), hands the
// records to the error scoreboard and counts the interrupt taken (coverage irq); it then
// waits for the summary chain to settle (64 NoC cycles) before it looks at the lines again,
// so a line still high then is a new error. enabled = 0 stops it after the current service.
// Each service's time in NoC cycles (from the call to its return, the stepped driver's APB
// transfers through the clock crossing included), its ERR_STATUS reads and its walks are
// recorded (svc_cycles, svc_nodes, svc_passes).
class ori_top_irq_agent;

  virtual ori_top_ctl_if ctl;
  ori_top_drv            drv;
  ori_top_err_sb         esb;
  ori_top_cov            cov;
  bit                    enabled;
  int unsigned           n_error;
  int unsigned           n_timeout;
  int unsigned           n_service;
  int unsigned           svc_cycles[$];
  int unsigned           svc_nodes [$];
  int unsigned           svc_passes[$];

  function new(virtual ori_top_ctl_if ctl, ori_top_drv drv, ori_top_err_sb esb, ori_top_cov cov);
    this.ctl  = ctl;
    this.drv  = drv;
    this.esb  = esb;
    this.cov  = cov;
    enabled   = 1'b1;
    n_error   = 0;
    n_timeout = 0;
    n_service = 0;
  endfunction

  task run();
    ori_top_err_rec recs[$];
    int             st;
    forever begin
      @(posedge ctl.clk_noc);
      if (!enabled || ctl.rst_noc_n !== 1'b1) continue;
      if (ctl.irq_error !== 1'b1 && ctl.irq_timeout !== 1'b1) continue;
      if (ctl.irq_error === 1'b1) begin
        n_error++;
        cov.sample_irq(0);
      end
      if (ctl.irq_timeout === 1'b1) begin
        n_timeout++;
        cov.sample_irq(1);
      end
      begin
        int unsigned t0;
        t0 = ctl.cycle;
        drv.service(recs, st, ctl.cycle);
        svc_cycles.push_back(ctl.cycle - t0);
        svc_nodes.push_back(drv.last_nodes_read);
        svc_passes.push_back(drv.last_passes);
      end
      n_service++;
      foreach (recs[i]) $display("%0t IRQ service: %s", $time, recs[i].sprint());
      esb.on_records(recs);
      repeat (64) @(posedge ctl.clk_noc);
    end
  endtask

  // Waits until both lines are low and no service is running (at most max_cycles).
  task automatic settle(int unsigned max_cycles);
    int unsigned n;
    n = 0;
    while (n < max_cycles && (ctl.irq_error === 1'b1 || ctl.irq_timeout === 1'b1)) begin
      @(posedge ctl.clk_noc);
      n++;
    end
    // One more service window, so that a service in progress ends.
    repeat (200) @(posedge ctl.clk_noc);
    drv.lock.get(1);
    drv.lock.put(1);
  endtask

endclass
