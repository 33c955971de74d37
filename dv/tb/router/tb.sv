// tb: router bench top. One ori_router (configuration index CfgIdx of ori_cfg_pkg, router
// RouterId) between link agents on all five ports, the node register port and the error event
// outputs. +test=random, errors, perf or gating picks the test class; +clkgate sets the router's
// clkgate_en_i for the whole run (default 0, tests may change it). A watchdog ends a hung run
// with TEST FAILED.
`include "ori_typedef.svh"

module tb #(
    parameter int unsigned CfgIdx    = 0,
    parameter int unsigned RouterId  = 5,
    parameter int unsigned MaxCycles = 200000
);
  import ori_tb_flit_pkg::*;
  import ori_link_agent_pkg::*;
  import ori_router_tb_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_cfg_pkg::cfg_by_index(CfgIdx);
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  `ORI_TYPEDEF_NOC(tb, Cfg)

  localparam int unsigned FlitW = $bits(tb_flit_t);

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  ori_router_ctl_if ctl (.clk_i(clk));
  ori_link_if in_if[NumPorts] (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );
  ori_link_if out_if[NumPorts] (
      .clk_i (clk),
      .rst_ni(ctl.rst_n)
  );

  tb_link_fwd_t       [NumPorts-1:0] in_fwd;
  tb_link_bwd_t       [NumPorts-1:0] in_bwd;
  tb_link_fwd_t       [NumPorts-1:0] out_fwd;
  tb_link_bwd_t       [NumPorts-1:0] out_bwd;

  virtual ori_link_if                in_vifs [NumPorts];
  virtual ori_link_if                out_vifs[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign in_fwd[p].flit    = tb_flit_t'(in_if[p].flit[FlitW-1:0]);
    assign in_fwd[p].valid   = in_if[p].valid;
    assign in_if[p].credit   = in_bwd[p].credit;
    assign out_if[p].flit    = flit_vec_t'(out_fwd[p].flit);
    assign out_if[p].valid   = out_fwd[p].valid;
    assign out_bwd[p].credit = out_if[p].credit;
    initial begin
      in_vifs[p]  = in_if[p];
      out_vifs[p] = out_if[p];
    end
  end

  ori_router #(
      .Cfg       (Cfg),
      .RouterId  (RouterId),
      .hdr_t     (tb_hdr_t),
      .flit_t    (tb_flit_t),
      .link_fwd_t(tb_link_fwd_t),
      .link_bwd_t(tb_link_bwd_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (ctl.rst_n),
      .in_fwd_i    (in_fwd),
      .in_bwd_o    (in_bwd),
      .out_fwd_o   (out_fwd),
      .out_bwd_i   (out_bwd),
      .node_req_i  (ctl.node_req),
      .node_rsp_o  (ctl.node_rsp),
      .hdr_err_o   (ctl.hdr_err),
      .pl_err_o    (ctl.pl_err),
      .clkgate_en_i(ctl.clkgate_en),
      .scan_mode_i (ctl.scan_mode),
      .scan_en_i   (ctl.scan_en),
      .perf_o      (ctl.perf),
      .gated_o     (ctl.gated)
  );

  // Probe on the clock gate's output: rising edges of the router's gated clock.
  always @(posedge dut.clk_gated) ctl.gclk_edges <= ctl.gclk_edges + 1;

  initial begin
    ori_router_env         env;
    ori_router_random_test rnd;
    ori_router_errors_test err;
    ori_router_perf_test   perf;
    ori_router_gating_test gating;
    string                 test;
    string                 name;
    int                    errors;
    ctl.rst_n      = 1'b0;
    ctl.node_req   = '0;
    ctl.clkgate_en = $test$plusargs("clkgate");
    ctl.scan_mode  = 1'b0;
    ctl.scan_en    = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    name   = $sformatf("cfg%0d_r%0d", CfgIdx, RouterId);
    errors = 0;
    if (FlitW != tb_cfg(CfgIdx).flit_w) begin
      $error("flit type %0d bits, flit document gives %0d", FlitW, tb_cfg(CfgIdx).flit_w);
      errors++;
    end
    #1;
    env = new(CfgIdx, RouterId, PortEn, ctl, in_vifs, out_vifs);
    env.start();
    env.reset_dut(5);
    $display("tb: %s, test %s, ports %b", name, test, PortEn);
    if (test == "errors") begin
      err = new(env, name);
      err.run();
    end else if (test == "perf") begin
      perf = new(env, name);
      perf.run();
      errors += perf.errors;
    end else if (test == "gating") begin
      gating = new(env, name);
      gating.run();
      errors += gating.errors;
    end else begin
      rnd = new(env, name);
      rnd.run();
    end
    errors += env.errors + env.sb.errors;
    for (int p = 0; p < NumPorts; p++) errors += env.drv[p].errors + env.rcv[p].errors;
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // +trace_links: one line per cycle with a valid or credit on any link of the router.
  bit trace_links;
  initial trace_links = $test$plusargs("trace_links");
  always @(posedge clk) begin
    if (trace_links && ctl.rst_n === 1'b1) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (in_fwd[p].valid != '0 || out_fwd[p].valid != '0 || in_bwd[p].credit != '0 ||
            out_bwd[p].credit != '0) begin
          $display("trace cycle %0d port %0d: in valid %b credit %b | out valid %b credit %b",
                   ctl.cycle, p, in_fwd[p].valid, in_bwd[p].credit, out_fwd[p].valid,
                   out_bwd[p].credit);
        end
      end
    end
  end

  // Outputs of an absent port stay zero.
  always @(posedge clk) begin
    if (ctl.rst_n === 1'b1) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!PortEn[p] && (out_fwd[p].valid != '0 || in_bwd[p].credit != '0)) begin
          $error("absent port %0d drives valid %b credit %b", p, out_fwd[p].valid,
                 in_bwd[p].credit);
          $display("TEST FAILED");
          $finish;
        end
      end
    end
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", MaxCycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
