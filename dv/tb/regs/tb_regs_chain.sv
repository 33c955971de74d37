// tb: regs_chain bench. ori_cfg of configuration CfgSel (ori_cfg_pkg::cfg_by_index: 0 the
// edge fabric, N = 16 stops; 2 the sensor hub, N = 8) with a chain of N ori_chain_stop
// instances; at each stop a router, an NI and a counter node model (ori_tb_router_node,
// ori_tb_ni_node, ori_tb_cnt_node) and, at even stops, a link-layer log model
// (ori_tb_link_node, offsets 0xC00 - 0xFFF). Stops without a router (index 3), without an NI
// (index mod 3 = 2), without a counter node (index mod 4 = 1) and without a link log (odd
// index) are built with HasRouter, HasNi, HasCnt or HasLink zero and their models check that
// they are never addressed.
// Every link of the chain is watched (ori_tb_chain_if). ori_tb_chain_test runs the steps.
// Clock period 2 ns; a watchdog ends a hung run with TEST FAILED.
`include "ori_apb_typedef.svh"

// The test layout names every bench's top module tb (--top-module tb).
/* verilator lint_off DECLFILENAME */
module tb #(
    parameter int unsigned CfgSel = 0
);

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgSel);
  localparam int unsigned N = ori_pkg::num_routers(Cfg);
  localparam int unsigned WatchdogNs = 4000000;

  `ORI_TYPEDEF_APB(tb_apb, 32, 32)

  function automatic bit stop_has_router(int unsigned k);
    return k != 3;
  endfunction

  function automatic bit stop_has_ni(int unsigned k);
    return (k % 3) != 2;
  endfunction

  function automatic bit stop_has_cnt(int unsigned k);
    return (k % 4) != 1;
  endfunction

  function automatic bit stop_has_link(int unsigned k);
    return (k % 2) == 0;
  endfunction

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_tb_regs_ctl_if u_ctl (.clk_i(clk));
  ori_apb_if u_apb (
      .clk_i (clk),
      .rst_ni(u_ctl.rst_n)
  );

  tb_apb_req_t                  apb_req;
  tb_apb_rsp_t                  apb_rsp;
  ori_pkg::chain_t        [N:0] chain;
  virtual ori_tb_chain_if       link_vif  [N+1];
  virtual ori_tb_node_if        rtr_vif   [  N];
  virtual ori_tb_node_if        ni_vif    [  N];
  virtual ori_tb_node_if        cnt_vif   [  N];
  virtual ori_tb_node_if        link_vif_n[  N];

  ori_apb_if_adapter #(
      .AddrW    (32),
      .apb_req_t(tb_apb_req_t),
      .apb_rsp_t(tb_apb_rsp_t)
  ) u_adapt (
      .bus      (u_apb),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  ori_cfg #(
      .Cfg      (Cfg),
      .AddrW    (32),
      .apb_req_t(tb_apb_req_t),
      .apb_rsp_t(tb_apb_rsp_t)
  ) u_cfg (
      .clk_i             (clk),
      .rst_ni            (u_ctl.rst_n),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp),
      .chain_o           (chain[0]),
      .chain_i           (chain[N]),
      .clkgate_en_o      (u_ctl.clkgate_en),
      .timeout_tick_o    (u_ctl.timeout_tick),
      .timeout_limit_o   (u_ctl.timeout_limit),
      .si_timeout_limit_o(),
      .cnt_ctrl_o        (),
      .quiesce_req_o     (),
      .quiesce_ack_i     ('0),
      // The error summary and interrupts (reliability specification) are not checked here.
      .sum_error_i       (1'b0),
      .sum_timeout_i     (1'b0),
      .sum_group_i       ('0),
      .irq_error_o       (u_ctl.irq_error),
      .irq_timeout_o     (u_ctl.irq_timeout)
  );

  for (genvar k = 0; k <= N; k++) begin : g_link
    ori_tb_chain_if u_link (.clk_i(clk));
    assign u_link.word = chain[k];
    initial link_vif[k] = u_link;
  end

  for (genvar k = 0; k < N; k++) begin : g_stop
    ori_tb_node_if u_rtr (
        .clk_i (clk),
        .rst_ni(u_ctl.rst_n)
    );
    ori_tb_node_if u_ni (
        .clk_i (clk),
        .rst_ni(u_ctl.rst_n)
    );
    ori_tb_node_if u_cnt (
        .clk_i (clk),
        .rst_ni(u_ctl.rst_n)
    );
    ori_tb_node_if u_link (
        .clk_i (clk),
        .rst_ni(u_ctl.rst_n)
    );

    ori_chain_stop #(
        .HasRouter(stop_has_router(k)),
        .HasNi    (stop_has_ni(k)),
        .HasCnt   (stop_has_cnt(k)),
        .HasLink  (stop_has_link(k))
    ) u_stop (
        .clk_i       (clk),
        .rst_ni      (u_ctl.rst_n),
        .stop_i      (ori_pkg::MaxNodeW'(k)),
        .chain_i     (chain[k]),
        .chain_o     (chain[k+1]),
        .router_req_o(u_rtr.req),
        .router_rsp_i(u_rtr.rsp),
        .ni_req_o    (u_ni.req),
        .ni_rsp_i    (u_ni.rsp),
        .cnt_req_o   (u_cnt.req),
        .cnt_rsp_i   (u_cnt.rsp),
        .link_req_o  (u_link.req),
        .link_rsp_i  (u_link.rsp)
    );

    // At most one node of a stop sees a request in a cycle.
    always @(posedge clk) begin
      if (u_ctl.rst_n && (32'(u_rtr.req.req) + 32'(u_ni.req.req) + 32'(u_cnt.req.req) +
                          32'(u_link.req.req) > 1)) begin
        $error("stop %0d: requests to two nodes in the same cycle", k);
      end
    end

    initial begin
      rtr_vif[k]    = u_rtr;
      ni_vif[k]     = u_ni;
      cnt_vif[k]    = u_cnt;
      link_vif_n[k] = u_link;
    end
  end

  // Reset as a level from power-up: high at time zero, falling before the first clock
  // edge, so that every asynchronous reset sees its edge whatever the initial state.
  initial begin
    u_ctl.rst_n = 1'b1;
    u_ctl.rst_n <= #100ps 1'b0;
  end

  initial begin : main
    ori_apb_agent_pkg::ori_apb_manager mgr;
    ori_tb_regs_pkg::ori_tb_chain_test test;
    int unsigned                       mismatches;
    @(posedge clk);
    mgr  = new("apb", u_apb);
    test = new($sformatf("regs_chain.n%0d", N), mgr, u_ctl, N);
    for (int unsigned k = 0; k <= N; k++) test.link[k] = link_vif[k];
    for (int unsigned k = 0; k < N; k++) begin
      test.has_router[k] = stop_has_router(k);
      test.has_ni[k] = stop_has_ni(k);
      test.has_cnt[k] = stop_has_cnt(k);
      test.has_link[k] = stop_has_link(k);
      test.rtr[k] = new($sformatf("router_node%0d", k), rtr_vif[k], stop_has_router(k), k, N, 1'b1);
      test.ni[k] = new($sformatf("ni_node%0d", k), ni_vif[k], stop_has_ni(k), k, N);
      test.cnt[k] = new($sformatf("cnt_node%0d", k), cnt_vif[k], stop_has_cnt(k), k);
      test.lnk[k] = new($sformatf("link_node%0d", k), link_vif_n[k], stop_has_link(k), k);
    end
    test.run();
    mismatches = test.errors + test.node_errors();
    ori_tb_util_pkg::ori_tb_finish(mismatches);
  end

  initial begin : watchdog
    #(WatchdogNs * 1ns);
    $error("watchdog: the test did not end within %0d ns", WatchdogNs);
    $display("TEST FAILED");
    $finish;
  end

endmodule
