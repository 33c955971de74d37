// tb: counter-node bench top. One ori_cnt_node (configuration index CfgIdx of ori_cfg_pkg,
// router RouterId, with the NI, MI and SI presence of that position's endpoint) with every port
// on ori_cnt_if, driven and checked by the test that +test=NAME selects. Expected values come
// from ori_cnt_model (the register specification), never from the design. A watchdog ends a
// hung run with TEST FAILED.
module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter int unsigned MaxCycles = 400000
);
  import ori_cnt_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgIdx);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);
  localparam bit HasNi = (Cfg.ep[RouterId] != ori_pkg::EpNone);
  localparam bit HasMi = ori_pkg::is_mi(Cfg.ep[RouterId]);
  localparam bit HasSi = ori_pkg::is_si(Cfg.ep[RouterId]);

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_cnt_if cif (.clk_i(clk));

  ori_cnt_node #(
      .Cfg      (Cfg),
      .RtrPortEn(PortEn),
      .HasNi    (HasNi),
      .HasMi    (HasMi),
      .HasSi    (HasSi)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (cif.rst_n),
      .cnt_ctrl_i      (cif.cnt_ctrl),
      .rtr_perf_i      (cif.rtr_perf),
      .rtr_gated_i     (cif.rtr_gated),
      .ni_perf_i       (cif.ni_perf),
      .mi_perf_i       (cif.mi_perf),
      .ni_stat_i       (cif.ni_stat),
      .ni_fence_clear_o(cif.ni_fence_clear),
      .node_req_i      (cif.node_req),
      .node_rsp_o      (cif.node_rsp)
  );

  // One case of the test selection: the test class cls on the bench interface and the model.
  `define ORI_CNT_TEST(cls) \
  begin                   \
    cls x;                \
    x = new(cif, m);      \
    t = x;                \
  end

  initial begin
    ori_cnt_model     m;
    ori_cnt_test_base t;
    string            name;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    cif.rst_n = 1'b1;
    cif.rst_n <= #100ps 1'b0;
    cif.node_req  = '0;
    cif.cnt_ctrl  = '0;
    cif.rtr_perf  = '0;
    cif.rtr_gated = 1'b0;
    cif.ni_perf   = '0;
    cif.mi_perf   = '0;
    cif.ni_stat   = '0;
    if (!$value$plusargs("test=%s", name)) name = "count";
    m = new(PortEn, HasNi, HasMi, HasSi);
    case (name)
      "count":    `ORI_CNT_TEST(ori_cnt_test_count)
      "sat":      `ORI_CNT_TEST(ori_cnt_test_sat)
      "freeze":   `ORI_CNT_TEST(ori_cnt_test_freeze)
      "clear":    `ORI_CNT_TEST(ori_cnt_test_clear)
      "enable":   `ORI_CNT_TEST(ori_cnt_test_enable)
      "absent":   `ORI_CNT_TEST(ori_cnt_test_absent)
      "unmapped": `ORI_CNT_TEST(ori_cnt_test_unmapped)
      "fence":    `ORI_CNT_TEST(ori_cnt_test_fence)
      default: begin
        $error("unknown test %s", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    repeat (5) @(posedge clk);
    cif.rst_n <= 1'b1;
    @(posedge clk);
    t.start();
    // The node's registers after reset are zero, like the model's.
    repeat (4) @(posedge clk);
    $display("tb: counter node cfg%0d r%0d, ports %b, NI %0d, MI %0d, SI %0d, test %s", CfgIdx,
             RouterId, PortEn, HasNi, HasMi, HasSi, name);
    t.check_all("after reset");
    t.run();
    $display("RESULT cnt_%s_cfg%0d_r%0d_checks %0d", name, CfgIdx, RouterId, t.checks);
    if (t.checks == 0) $error("no check was made");
    ori_tb_util_pkg::ori_tb_finish(t.errors + int'(t.checks == 0));
  end
  `undef ORI_CNT_TEST

  initial ori_tb_util_pkg::ori_tb_watchdog(MaxCycles * 2ns);

endmodule
