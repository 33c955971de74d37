// ori_router_harness: the router harness shared by the router and router error-injection
// benches. One ori_router (configuration index CfgIdx of ori_cfg_pkg, router RouterId) with a
// 2 ns clock, ori_router_ctl_if (reset, node register port, error events, clock-gate and scan
// controls, performance events), link interfaces on all five ports (in_vifs, out_vifs for the
// link agents) and the error-injection port on inj_i / inj_fire_o. At time 0: reset asserted,
// node port idle, clkgate_en from +clkgate, scan inactive. Checks: the flit type width against
// the flit document, an absent port's outputs stay zero, a watchdog of MaxCycles. +trace_links
// prints one line per cycle with a valid or credit on any link.
`include "ori_typedef.svh"

module ori_router_harness #(
    parameter  int unsigned CfgIdx    = 0,
    parameter  int unsigned RouterId  = 5,
    parameter  int unsigned MaxCycles = 200000,
    localparam int unsigned NumPorts  = ori_pkg::NumPorts
) (
    output logic                         clk,
    // Error injection (reliability specification); zero where a bench injects nothing
    input  ori_pkg::inj_t [NumPorts-1:0] inj_i,
    output logic          [NumPorts-1:0] inj_fire_o
);
  import ori_tb_flit_pkg::*;

  localparam ori_pkg::cfg_t Cfg = ori_tb_cfg_pkg::vc_layer_cfg(CfgIdx);
  localparam logic [NumPorts-1:0] PortEn = ori_pkg::port_en(Cfg, RouterId);

  `ORI_TYPEDEF_NOC(tb, Cfg)

  localparam int unsigned FlitW = $bits(tb_flit_t);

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
      .PortEn    (PortEn),
      .hdr_t     (tb_hdr_t),
      .flit_t    (tb_flit_t),
      .link_fwd_t(tb_link_fwd_t),
      .link_bwd_t(tb_link_bwd_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (ctl.rst_n),
      .strap_i     (ori_strap_pkg::router_strap(Cfg, RouterId)),
      .in_fwd_i    (in_fwd),
      .in_bwd_o    (in_bwd),
      .out_fwd_o   (out_fwd),
      .out_bwd_i   (out_bwd),
      .node_req_i  (ctl.node_req),
      .node_rsp_o  (ctl.node_rsp),
      .hdr_err_o   (ctl.hdr_err),
      .pl_err_o    (ctl.pl_err),
      .inj_i       (inj_i),
      .inj_fire_o  (inj_fire_o),
      .clkgate_en_i(ctl.clkgate_en),
      .scan_mode_i (ctl.scan_mode),
      .scan_en_i   (ctl.scan_en),
      .perf_o      (ctl.perf),
      .gated_o     (ctl.gated)
  );

  // Probe on the clock gate's output: rising edges of the router's gated clock.
  always @(posedge dut.clk_gated) ctl.gclk_edges <= ctl.gclk_edges + 1;

  initial begin
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    ctl.rst_n = 1'b1;
    ctl.rst_n <= #100ps 1'b0;
    ctl.node_req   = '0;
    ctl.clkgate_en = $test$plusargs("clkgate");
    ctl.scan_mode  = 1'b0;
    ctl.scan_en    = 1'b0;
    if (FlitW != tb_cfg(CfgIdx).flit_w) begin
      $error("flit type %0d bits, flit document gives %0d", FlitW, tb_cfg(CfgIdx).flit_w);
    end
  end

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
