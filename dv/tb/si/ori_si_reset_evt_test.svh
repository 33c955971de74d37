// ori_si_reset_evt_test: event and status pulses of the SI out of reset (AXI subordinate
// interface specification, "Answers of the SI": stat_o.fenced_rsp pulses once per transaction
// answered by the SI; evt_o pulses once per event). Three rounds: a window of 300 cycles with
// no transaction delivered, in which stat_o.fenced_rsp and every evt_o bit stay low (the first
// window follows the power-up reset); a batch of clean transactions that completes normally
// (no pulse either, as none is answered by the SI or in error); a reset of 10 cycles.
class ori_si_reset_evt_test extends ori_si_test;

  int unsigned n_fenced_rsp;
  int unsigned n_evt;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  task watch();
    forever begin
      @(posedge nvif.clk_i);
      if (!tvif.rst_n) continue;
      if (tvif.stat.fenced_rsp === 1'b1) n_fenced_rsp++;
      if (tvif.evt !== '0) n_evt++;
    end
  endtask

  task check_quiet(string phase, int unsigned cycles);
    int unsigned fr0;
    int unsigned ev0;
    fr0 = n_fenced_rsp;
    ev0 = n_evt;
    repeat (cycles) @(posedge nvif.clk_i);
    if (n_fenced_rsp != fr0) begin
      sb.fail($sformatf(
              "%s: %0d fenced_rsp pulses, none answered by the SI", phase, n_fenced_rsp - fr0));
    end
    if (n_evt != ev0) sb.fail($sformatf("%s: %0d cycles with an event pulse", phase, n_evt - ev0));
  endtask

  virtual task run_mode(string mode);
    fork
      watch();
    join_none
    set_backpressure(100);
    for (int r = 0; r < 3; r++) begin
      check_quiet($sformatf("round %0d: after reset, no transaction", r), 300);
      for (int unsigned i = 0; i < 12; i++) send(gen(srcs[i%srcs.size()], i[0], rand_slot()));
      quiesce($sformatf("round %0d: clean batch", r));
      check_quiet($sformatf("round %0d: after a clean batch", r), 50);
      reset(10);
    end
  endtask

endclass
