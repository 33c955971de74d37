// ori_si_fence_test: a subordinate that never answers (AXI subordinate interface
// specification, "Subordinate time-out and fence"), with the subordinate timeout at 150 ticks
// of 4 cycles:
//   clean traffic first;
//   the subordinate stops answering (BVALID and RVALID never raised) with writes and reads of
//     several sources at it: within the limit (plus a margin) sub_timeout pulses once, the fence
//     rises (NI_STATUS fenced), and every transaction held for the subordinate is answered
//     SLVERR toward its MI (B, or len + 1 R beats of zero data, with its slot and epoch);
//   while fenced: later writes and reads are answered SLVERR by the SI, their W packets drained,
//     none reaches the AXI port; stat_o.fenced_rsp pulses once per transaction answered by the
//     SI;
//   (+si_test=fence_rd: the hung transactions are all reads; +si_test=fence_epoch: they
//     carry random nonzero epochs)
//   the endpoint is reset (the subordinate agent forgets everything and answers again, the
//     AXI checker's bookkeeping is reset with it) and
//     fence_clear_i pulses: the fence falls and traffic completes normally again.
class ori_si_fence_test extends ori_si_test;

  localparam int unsigned Period = 4;
  localparam int unsigned Limit = 150;

  int unsigned n_fenced_rsp;
  // Variants: the hung transactions all reads (so that only the read timers can fence), and
  // with nonzero epochs (so that every answer of the SI must carry the request's).
  bit          stuck_reads_only;
  bit          stuck_epochs;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  task watch();
    forever begin
      @(posedge nvif.clk_i);
      if (tvif.rst_n && tvif.stat.fenced_rsp) n_fenced_rsp++;
    end
  endtask

  virtual task run_mode(string mode);
    ori_si_txn   t;
    ori_si_txn   stuck  [$];
    int unsigned t0;
    int unsigned n_to;
    int unsigned aw0;
    int unsigned ar0;
    int unsigned waited;
    int unsigned fr0;
    fork
      watch();
    join_none
    set_backpressure(100);
    sub.lat_min            = 0;
    sub.lat_max            = 4;
    tvif.prescale          = Period - 1;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(Limit);
    random_traffic(100, 0, 0);
    quiesce("before the hang");
    // The subordinate stops answering.
    sub.b_valid_pct = 0;
    sub.r_valid_pct = 0;
    n_to            = tvif.n_sub_timeout;
    t0              = nvif.cycle;
    fr0             = n_fenced_rsp;
    // Every slot free: advance each slot's epoch by 1 to 7, as after that many transactions
    // of the slot lost and answered by its MI's timeout.
    if (stuck_epochs) begin
      foreach (srcs[s]) begin
        for (int unsigned k = 0; k < 16; k++) begin
          sb.slot_epoch[srcs[s]][k] = sb.slot_epoch[srcs[s]][k] + 4'($urandom_range(7, 1));
        end
      end
    end
    for (int unsigned i = 0; i < 8; i++) begin
      t           = gen(srcs[i%srcs.size()], stuck_reads_only ? 1'b0 : i[0], (i << 4) | 1);
      t.si_answer = 1'b1;
      stuck.push_back(t);
      send(t);
    end
    waited = 0;
    while (tvif.stat.fenced !== 1'b1 && waited < 20000) begin
      @(posedge nvif.clk_i);
      waited++;
    end
    $display("fence: sub_timeout %0d cycles after the first request (limit %0d ticks of %0d)",
             nvif.cycle - t0, Limit, Period);
    if (tvif.stat.fenced !== 1'b1) sb.fail("the SI did not fence the hung subordinate");
    if (nvif.cycle - t0 < (Limit - 1) * Period) begin
      sb.fail($sformatf("fenced after %0d cycles, before the limit", nvif.cycle - t0));
    end
    if (nvif.cycle - t0 > (Limit + 1) * Period + 200) begin
      sb.fail($sformatf("fenced after %0d cycles, limit %0d", nvif.cycle - t0, Limit * Period));
    end
    // Requests while fenced: answered by the SI, nothing reaches the AXI port.
    aw0 = sb.axi_aw_cnt;
    ar0 = sb.axi_ar_cnt;
    for (int unsigned i = 0; i < 20; i++) begin
      t           = gen(srcs[i%srcs.size()], 1'($urandom_range(1)), ((i + 16) << 4) | 2);
      t.si_answer = 1'b1;
      send(t);
    end
    waited = 0;
    while (!(drv.idle() && sb.all_done()) && waited < 20000) begin
      @(posedge nvif.clk_i);
      waited++;
    end
    if (sb.axi_aw_cnt != aw0 || sb.axi_ar_cnt != ar0) begin
      sb.fail($sformatf(
              "%0d AW and %0d AR handshakes while fenced", sb.axi_aw_cnt - aw0, sb.axi_ar_cnt - ar0
              ));
    end
    quiesce("fenced");
    if (tvif.n_sub_timeout - n_to != 1) begin
      sb.fail($sformatf("%0d sub_timeout events, one expected", tvif.n_sub_timeout - n_to));
    end
    $display("fence: %0d transactions answered by the SI (fenced_rsp), %0d expected",
             n_fenced_rsp - fr0, 28);
    if (n_fenced_rsp - fr0 != 28) sb.fail("fenced_rsp count differs from the answered requests");
    if (tvif.stat.fenced !== 1'b1) sb.fail("the fence fell without fence_clear");
    // Endpoint reset, then the fence is cleared.
    tvif.ep_rst_n <= 1'b0;
    sub.clear();
    sub.b_valid_pct = 100;
    sub.r_valid_pct = 100;
    repeat (20) @(posedge nvif.clk_i);
    tvif.ep_rst_n <= 1'b1;
    tvif.pulse_fence_clear();
    repeat (2) @(posedge nvif.clk_i);
    if (tvif.stat.fenced !== 1'b0) sb.fail("the fence did not fall on fence_clear");
    random_traffic(200, 0, 0);
    quiesce("after fence_clear");
    tvif.prescale          = 63;
    tvif.sub_timeout_limit = ori_pkg::TimeoutW'(512);
  endtask

endclass
