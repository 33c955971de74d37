// ori_si_order_full_test: a full order FIFO (AXI subordinate interface specification, "Writes:
// pending-write store and W pairing", AW arrival). One source sends Cfg.mi_outstanding writes
// whose W packets are all lost, so its order FIFO fills with their AWs; its MI times the first
// one out and reuses the slot with the next epoch. That AW arrives at the full FIFO: it is
// stored (replacing the stale entry, one discard) but takes no order entry. Its W packet then
// finds the other lost writes' AWs at the front one after the other and fills each (rule 7:
// WSTRB 0 beats, B SLVERR, one poison_rsp each), and with the FIFO empty pairs with its own
// stored AW (rule 6). Expected: mi_outstanding - 1 poison_rsp events, one discard, the filled
// writes answered SLVERR, the reused slot's write issued with its data, and the timed-out
// write never reaching the subordinate (ori_si_scoreboard). Run twice, from two sources.
class ori_si_order_full_test extends ori_si_pairing_test;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  task order_full(int unsigned src, int unsigned round);
    ori_si_txn   lost   [$];
    ori_si_txn   a;
    ori_si_txn   b;
    int unsigned p0;
    int unsigned x0;
    int unsigned n;
    int unsigned waited;
    int unsigned aw0;
    n   = cfg.mi_outstanding;
    aw0 = sb.axi_aw_cnt;
    p0  = tvif.n_poison;
    x0  = tvif.n_discard;
    for (int unsigned i = 0; i < n; i++) begin
      a        = gen(src, 1'b1, ((round * 32 + i) << 4) | (i % 13));
      a.w_lost = 1'b1;
      send(a);
      lost.push_back(a);
    end
    // Every AW taken and written before the slot is reused.
    waited = 0;
    while (drv.q[ori_pkg::MsgReq].size() != 0 && waited < 5000) begin
      @(posedge nvif.clk_i);
      waited++;
    end
    repeat (50) @(posedge nvif.clk_i);
    if (sb.axi_aw_cnt != aw0) begin
      sb.fail(
          $sformatf(
          "order full %0d: %0d AWs issued before any W packet arrived", round, sb.axi_aw_cnt - aw0
          ));
    end
    mi_timeout(lost[0]);
    b = gen(src, 1'b1, ((round * 32 + 31) << 4) | 2);
    send(b);
    if (b.slot != lost[0].slot || b.epoch != lost[0].epoch + 4'd1) begin
      sb.fail($sformatf("bench: %s did not reuse the slot of %s", b.sprint(), lost[0].sprint()));
    end
    quiesce($sformatf("order full %0d", round));
    expect_events($sformatf("order full %0d", round), p0, x0, n - 1, 1);
  endtask

  virtual task run_mode(string mode);
    set_backpressure(100);
    sub.lat_min = 0;
    sub.lat_max = 4;
    aw_first    = 1'b1;
    order_full(srcs[0], 0);
    order_full(srcs[srcs.size()-1], 1);
    aw_first = 1'b0;
  endtask

endclass
