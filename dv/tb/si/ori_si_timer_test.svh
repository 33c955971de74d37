// ori_si_timer_test: the subordinate time-out counts only tick periods in which the subordinate
// made no progress (AXI subordinate interface specification, "Subordinate time-out and fence":
// a transaction that waits while the subordinate serves others does not age). Limit 24 ticks
// of 4 cycles; 12 reads of 16 beats, then 12 writes of 16 beats, are queued at a subordinate
// that answers after 0 to 2 cycles with no backpressure, so it makes progress in nearly every
// period while the last of each batch waits about 180 cycles, far past the limit: no
// sub_timeout pulse, the fence stays low and every transaction completes with the response of
// its page (scoreboard as in si_random_edge).
class ori_si_timer_test extends ori_si_test;

  localparam int unsigned Period = 4;
  localparam int unsigned Limit = 24;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  virtual task run_mode(string mode);
    int unsigned n_to;
    set_backpressure(100);
    sub.lat_min            = 0;
    sub.lat_max            = 2;
    tvif.prescale          = Period - 1;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(Limit);
    n_to                   = tvif.n_sub_timeout;
    for (int unsigned d = 0; d < 2; d++) begin
      for (int unsigned i = 0; i < 12; i++) begin
        send(gen(srcs[i%srcs.size()], d[0], (i << 4) | 1, ori_pkg::AxiBurstIncr, max_size(), 15, 0
             ));
      end
      quiesce(d ? "writes queued behind each other" : "reads queued behind each other");
    end
    if (tvif.n_sub_timeout != n_to) begin
      sb.fail(
          $sformatf(
          "%0d sub_timeout events while the subordinate made progress", tvif.n_sub_timeout - n_to));
    end
    if (tvif.stat.fenced !== 1'b0) sb.fail("fenced while the subordinate made progress");
    tvif.prescale          = 63;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(512);
  endtask

endclass
