// ori_si_quiesce_test: quiesce of the SI at unit level (AXI subordinate interface
// specification, "Quiesce", "Answers of the SI"), four rounds:
//   a batch of transactions is delivered to the SI (the subordinate answers after 100 to 300
//     cycles); once every packet of it has been taken, quiesce_req rises;
//   a second batch arrives while quiesce_req is high: every one is answered SLVERR by the SI
//     (W drained, never issued: no AW or AR handshake on the AXI port), stat_o.fenced_rsp once
//     each;
//   quiesce_ack stays low while the subordinate holds a transaction of the first batch and rises
//     once it holds none; it stays high while the request is high (stat_o mirrors both, fenced
//     stays 0), and falls in the cycle after the request falls;
//   a third batch after the release goes to the subordinate and completes normally.
class ori_si_quiesce_test extends ori_si_test;

  int unsigned n_fenced_rsp;
  int unsigned early_acks;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    super.new(noc_cfg, node, is_lite, tb_vif, ni_vif, axi_vif);
  endfunction

  task watch();
    forever begin
      @(posedge nvif.clk_i);
      if (!tvif.rst_n) continue;
      if (tvif.stat.fenced_rsp) n_fenced_rsp++;
      if (tvif.quiesce_ack === 1'b1 && (sb.axi_wr_os != 0 || sb.axi_rd_os != 0)) early_acks++;
      if (tvif.stat.fenced !== 1'b0) sb.fail("fenced set by a quiesce");
    end
  endtask

  virtual task run_mode(string mode);
    ori_si_txn   t;
    int unsigned aw0;
    int unsigned ar0;
    int unsigned fr0;
    int unsigned waited;
    fork
      watch();
    join_none
    set_backpressure(100);
    for (int r = 0; r < 4; r++) begin
      sub.lat_min = 100;
      sub.lat_max = 300;
      for (int unsigned i = 0; i < 12; i++) send(gen(srcs[i%srcs.size()], i[0], rand_slot()));
      waited = 0;
      while (!drv.idle() && waited < 20000) begin
        @(posedge nvif.clk_i);
        waited++;
      end
      repeat (4) @(posedge nvif.clk_i);
      tvif.quiesce_req <= 1'b1;
      repeat (2) @(posedge nvif.clk_i);
      aw0 = sb.axi_aw_cnt;
      ar0 = sb.axi_ar_cnt;
      fr0 = n_fenced_rsp;
      for (int unsigned i = 0; i < 10; i++) begin
        t           = gen(srcs[(i+r)%srcs.size()], 1'($urandom_range(1)), ((i + 32) << 4) | 3);
        t.si_answer = 1'b1;
        send(t);
      end
      waited = 0;
      while (tvif.quiesce_ack !== 1'b1 && waited < 50000) begin
        @(posedge nvif.clk_i);
        waited++;
      end
      if (tvif.quiesce_ack !== 1'b1) sb.fail($sformatf("round %0d: no acknowledge", r));
      $display("SI quiesce round %0d: acknowledged %0d cycles after the second batch", r, waited);
      quiesce($sformatf("quiesce round %0d", r));
      if (sb.axi_aw_cnt - aw0 + sb.axi_ar_cnt - ar0 > 0) begin
        // Handshakes of the first batch may still come after the request; the second batch's
        // never do: the scoreboard (si_answer) checks that none reached the subordinate.
        $display("SI quiesce round %0d: %0d AXI address handshakes after the request (first batch)",
                 r, sb.axi_aw_cnt - aw0 + sb.axi_ar_cnt - ar0);
      end
      if (n_fenced_rsp - fr0 != 10) begin
        sb.fail($sformatf("round %0d: %0d fenced_rsp pulses, 10 expected", r, n_fenced_rsp - fr0));
      end
      if (tvif.quiesce_ack !== 1'b1 || tvif.stat.quiesce_ack !== 1'b1 ||
          tvif.stat.quiesce_req !== 1'b1) begin
        sb.fail($sformatf("round %0d: acknowledge or status fell while requested", r));
      end
      tvif.quiesce_req <= 1'b0;
      @(posedge nvif.clk_i);
      @(posedge nvif.clk_i);
      #1ps;
      if (tvif.quiesce_ack !== 1'b0) sb.fail($sformatf("round %0d: acknowledge after release", r));
      sub.lat_min = 0;
      sub.lat_max = 20;
      random_traffic(60, 0, 0);
      quiesce($sformatf("after quiesce round %0d", r));
    end
    if (early_acks != 0) begin
      sb.fail($sformatf(
              "%0d cycles acknowledged with the subordinate holding transactions", early_acks));
    end
  endtask

endclass
