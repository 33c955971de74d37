// tb: network bench. ori_net_harness: ori_network of configuration CfgSel
// (ori_net_cfg_pkg::net_cfg; the reference model runs on ori_net_cfg_pkg::model_index) with one
// ori_ni_flit_port at every endpoint, each driven by the NI-side agent over an ori_ni_if. The
// endpoint links are copied into ori_net_mon_if for the credit balance check, and every error
// event of the routers and NI ejection ports, every link-layer event and every link-layer
// retry, replay or failed flag is reported and counted (a fault-free run must have none).
// Node register ports are idle. Plusargs: +NET_TEST=traffic|saturate|perf|gating|dateline
// selects the test; +NET_MAX_CYCLES=n the global watchdog (default 2,000,000 cycles), after
// which the test fails; +NET_CLKGATE sets every router's clkgate_en_i (clock gates may switch
// off; default off), and the bench then prints the cycles each router's clock was gated off;
// +NET_INJ_PER=n injects uncorrectable errors on every link, one per n flits on average
// (ori_net_err_inj; with the link layer on: every one must end in a replay, and the errors,
// replays and the rate are printed).
module tb #(
    parameter int unsigned CfgSel = 0
);

  import ori_pkg::*;
  import ori_net_tb_pkg::*;

  localparam cfg_t Cfg = ori_net_cfg_pkg::net_cfg(CfgSel);
  localparam int unsigned NumEp = num_ep(Cfg);
  localparam int unsigned NumRouters = num_routers(Cfg);
  localparam int unsigned ModelCfg = ori_net_cfg_pkg::model_index(CfgSel);

  // ------------------------------------------------------------------------------------------
  // Clock and reset: 2 ns period; power-on reset for 10 cycles, plus resets asked for by the
  // tests through the monitor.
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic por_n;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    // Reset as a level from power-up: high at time zero, falling before the first clock
    // edge, so that every asynchronous reset sees its edge whatever the initial state.
    por_n = 1'b1;
    por_n <= #100ps 1'b0;
    repeat (10) @(posedge clk);
    por_n <= 1'b1;
  end

  always #1ns clk = ~clk;

  ori_net_mon_if u_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  assign rst_n = por_n & ~u_mon.rst_req;

  // ------------------------------------------------------------------------------------------
  // Network
  // ------------------------------------------------------------------------------------------
  err_evt_t        [NumRouters-1:0][NumPorts-1:0] net_hdr_err;
  err_evt_t        [NumRouters-1:0][NumPorts-1:0] net_pl_err;
  err_evt_t        [     NumEp-1:0]               ni_hdr_err;
  err_evt_t        [     NumEp-1:0]               ni_pl_err;
  ni_perf_t        [     NumEp-1:0]               ni_perf;  // counted in u_gate
  link_evt_t       [NumRouters-1:0][NumPorts-1:0] net_link_rx_evt;
  link_evt_t       [NumRouters-1:0][NumPorts-1:0] net_link_tx_evt;
  link_perf_t      [NumRouters-1:0][NumPorts-1:0] net_link_perf;
  link_evt_t       [     NumEp-1:0]               ni_link_rx_evt;
  link_evt_t       [     NumEp-1:0]               ni_link_tx_evt;
  link_perf_t      [     NumEp-1:0]               ni_link_perf;

  // Router clock gating: off unless +NET_CLKGATE; scan inputs inactive.
  logic                                           clkgate_en;
  logic            [NumRouters-1:0]               gated;
  port_perf_t      [NumRouters-1:0][NumPorts-1:0] net_perf;  // counted in u_gate
  longint unsigned                                gated_cycles                   [NumRouters];

  ori_net_gate_if u_gate (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  bit clkgate_plusarg;
  initial clkgate_plusarg = $test$plusargs("NET_CLKGATE");
  assign clkgate_en = clkgate_plusarg || u_gate.clkgate_en;

  for (genvar r = 0; r < ori_pkg::MaxRouters; r++) begin : g_gate_probe
    if (r < NumRouters) begin : g_router
      assign u_gate.gated[r] = gated[r];
      assign u_gate.perf[r]  = net_perf[r];
      always @(posedge h.u_network.g_router[r].u_router.clk_gated) begin
        u_gate.gclk_edges[r] <= u_gate.gclk_edges[r] + 1;
      end
    end else begin : g_none
      assign u_gate.gated[r] = 1'b0;
      assign u_gate.perf[r]  = '0;
      always @(posedge clk) u_gate.gclk_edges[r] <= u_gate.gclk_edges[r] + 1;
    end
  end

  initial begin
    for (int unsigned r = 0; r < NumRouters; r++) gated_cycles[r] = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned r = 0; r < NumRouters; r++) begin
        if (gated[r]) gated_cycles[r] = gated_cycles[r] + 1;
      end
    end
  end

  // Link error injection (+NET_INJ_PER; off without it).
  inj_t [NumRouters-1:0][NumPorts-1:0] net_inj;
  logic [NumRouters-1:0][NumPorts-1:0] net_fire;
  inj_t [     NumEp-1:0]               ni_inj;
  logic [     NumEp-1:0]               ni_fire;

  ori_net_err_inj #(
      .Cfg(Cfg)
  ) u_err_inj (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .en_i      (u_mon.inj_en),
      .net_perf_i(net_perf),
      .net_inj_o (net_inj),
      .net_fire_i(net_fire),
      .ni_perf_i (ni_perf),
      .ni_inj_o  (ni_inj),
      .ni_fire_i (ni_fire)
  );

  ori_net_harness #(
      .CfgSel(CfgSel)
  ) h (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mon              (u_mon),
      .net_inj_i        (net_inj),
      .net_fire_o       (net_fire),
      .net_hdr_err_o    (net_hdr_err),
      .net_pl_err_o     (net_pl_err),
      .clkgate_en_i     ({NumRouters{clkgate_en}}),
      .gated_o          (gated),
      .net_perf_o       (net_perf),
      .ni_inj_i         (ni_inj),
      .ni_fire_o        (ni_fire),
      .ni_hdr_err_o     (ni_hdr_err),
      .ni_pl_err_o      (ni_pl_err),
      .ni_perf_o        (ni_perf),
      .net_link_rx_evt_o(net_link_rx_evt),
      .net_link_tx_evt_o(net_link_tx_evt),
      .net_link_perf_o  (net_link_perf),
      .ni_link_rx_evt_o (ni_link_rx_evt),
      .ni_link_tx_evt_o (ni_link_tx_evt),
      .ni_link_perf_o   (ni_link_perf)
  );

  for (genvar e = 0; e < NumEp; e++) begin : gen_ep
    assign u_gate.ni_perf[e] = ni_perf[e];
  end

  for (genvar e = NumEp; e < ori_pkg::MaxRouters; e++) begin : gen_no_ep
    assign u_gate.ni_perf[e] = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Error events: none is expected in a fault-free run.
  // ------------------------------------------------------------------------------------------
  function automatic string evt_text(err_evt_t evt);
    return $sformatf(
        "%s vc %0d syndrome %h src %0d dst %0d",
        evt.kind.name(),
        evt.vc,
        evt.syndrome,
        evt.src,
        evt.dst
    );
  endfunction

  function automatic string link_text(link_evt_t evt, link_perf_t perf);
    return $sformatf(
        "%s exp %0d rcv %0d, retry %0b replay %0b failed %0b",
        evt.kind.name(),
        evt.exp_seq,
        evt.rcv_seq,
        perf.retry,
        perf.replay,
        perf.failed
    );
  endfunction

  function automatic bit link_quiet(link_evt_t rx, link_evt_t tx, link_perf_t perf);
    return rx.kind == LinkErrNone && tx.kind == LinkErrNone && !perf.retry && !perf.replay
        && !perf.failed;
  endfunction

  // With the link error injection on, the events an injected error causes are counted here,
  // not reported: an uncorrectable header or payload at a receiver, a replay started and the
  // flits sent again at a sender (retries and replays per sending port, u_err_inj's index).
  // Every other link event stays an error.
  longint unsigned link_hdr_evts;
  longint unsigned link_pl_evts;
  longint unsigned link_retries  [NumRouters*NumPorts+NumEp];
  longint unsigned link_replays  [NumRouters*NumPorts+NumEp];

  initial begin
    link_hdr_evts = 0;
    link_pl_evts  = 0;
    foreach (link_retries[s]) begin
      link_retries[s] = 0;
      link_replays[s] = 0;
    end
  end

  // Counts the expected part of one port's link events; 1 when nothing else is left.
  function automatic bit link_expected(link_evt_t rx, link_evt_t tx, link_perf_t perf,
                                       int unsigned s);
    if (u_err_inj.per == 0) return link_quiet(rx, tx, perf);
    if (rx.kind == LinkErrHdr) link_hdr_evts++;
    if (rx.kind == LinkErrPl) link_pl_evts++;
    if (perf.retry) link_retries[s]++;
    if (perf.replay) link_replays[s]++;
    return (rx.kind inside {LinkErrNone, LinkErrHdr, LinkErrPl}) && tx.kind == LinkErrNone &&
        !perf.failed;
  endfunction

  // End of test with injection: each fired injection is one uncorrectable event of its class
  // at the receiver and one replay started by its sender, which sends at least that flit again.
  function automatic int unsigned inj_check();
    int unsigned     fails;
    longint unsigned retries;
    longint unsigned replays;
    fails   = 0;
    retries = 0;
    replays = 0;
    foreach (link_retries[s]) begin
      retries += link_retries[s];
      replays += link_replays[s];
      if (link_retries[s] != u_err_inj.fires_q[s] || link_replays[s] < link_retries[s]) begin
        fails++;
        $error("sending port %0d: %0d injections fired, %0d replays started, %0d flits replayed",
               s, u_err_inj.fires_q[s], link_retries[s], link_replays[s]);
      end
    end
    if (link_hdr_evts != u_err_inj.n_hdr || link_pl_evts != u_err_inj.n_fired - u_err_inj.n_hdr)
    begin
      fails++;
      $error("receivers: %0d header and %0d payload errors seen, %0d and %0d injected",
             link_hdr_evts, link_pl_evts, u_err_inj.n_hdr, u_err_inj.n_fired - u_err_inj.n_hdr);
    end
    $display("network bench: link error injection, one per %0d flits and link on average:",
             u_err_inj.per);
    $display("network bench: %0d flits sent, %0d injections fired (%0d header, %0d payload)",
             u_err_inj.n_flits, u_err_inj.n_fired, u_err_inj.n_hdr,
             u_err_inj.n_fired - u_err_inj.n_hdr);
    $display("network bench: %0d replays started, %0d flits sent again", retries, replays);
    if (u_err_inj.n_flits > 0) begin
      $display(
          "RESULT link_error_rate_per_1000_flits %0.3f (one uncorrectable error per %0d flits %s",
          1000.0 * real'(u_err_inj.n_fired) / real'(u_err_inj.n_flits), u_err_inj.per,
          "and link asked)");
    end
    return fails;
  endfunction

  initial u_mon.err_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned r = 0; r < NumRouters; r++) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (net_hdr_err[r][p].kind != ErrNone) begin
            u_mon.err_count <= u_mon.err_count + 1;
            $error("cycle %0d: router %0d port %0d header event %s", u_mon.cycle, r, p, evt_text(
                   net_hdr_err[r][p]));
          end
          if (net_pl_err[r][p].kind != ErrNone) begin
            u_mon.err_count <= u_mon.err_count + 1;
            $error("cycle %0d: router %0d port %0d payload event %s", u_mon.cycle, r, p, evt_text(
                   net_pl_err[r][p]));
          end
          if (!link_expected(
                  net_link_rx_evt[r][p],
                  net_link_tx_evt[r][p],
                  net_link_perf[r][p],
                  r * NumPorts + p
              )) begin
            u_mon.err_count <= u_mon.err_count + 1;
            $error("cycle %0d: router %0d port %0d link layer: receiver %s; sender %s",
                   u_mon.cycle, r, p, net_link_rx_evt[r][p].kind.name(), link_text(
                   net_link_tx_evt[r][p], net_link_perf[r][p]));
          end
        end
      end
      for (int unsigned e = 0; e < NumEp; e++) begin
        if (ni_hdr_err[e].kind != ErrNone || ni_pl_err[e].kind != ErrNone) begin
          u_mon.err_count <= u_mon.err_count + 1;
          $error("cycle %0d: NI %0d ejection events: header %s, payload %s", u_mon.cycle,
                 ep_router(Cfg, e), evt_text(ni_hdr_err[e]), evt_text(ni_pl_err[e]));
        end
        if (!link_expected(
                ni_link_rx_evt[e], ni_link_tx_evt[e], ni_link_perf[e], NumRouters * NumPorts + e
            )) begin
          u_mon.err_count <= u_mon.err_count + 1;
          $error("cycle %0d: NI %0d link layer: receiver %s; sender %s", u_mon.cycle, ep_router(
                 Cfg, e), ni_link_rx_evt[e].kind.name(), link_text(ni_link_tx_evt[e],
                                                                   ni_link_perf[e]));
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------------------------------
  int unsigned max_cycles;

  initial begin
    ori_net_env           env;
    ori_net_traffic_test  traffic;
    ori_net_saturate_test saturate;
    ori_net_perf_test     perf;
    ori_net_gating_test   gating;
    ori_net_dateline_test dateline;
    string                test_name;
    int unsigned          failures;
    if (!$value$plusargs("NET_TEST=%s", test_name)) test_name = "traffic";
    if (ori_model_dpi_pkg::ori_model_num_routers(int'(ModelCfg)) != int'(NumRouters)) begin
      $error("reference model configuration %0d has %0d routers, bench %0d", ModelCfg,
             ori_model_dpi_pkg::ori_model_num_routers(int'(ModelCfg)), NumRouters);
      $display("TEST FAILED");
      $finish;
    end
    @(posedge clk);
    env = new(ModelCfg, Cfg, u_mon);
    for (int unsigned e = 0; e < NumEp; e++) env.connect(h.ni_bus[e]);
    env.start();
    while (!rst_n) @(posedge clk);
    repeat (5) @(posedge clk);
    $display(
        "network bench: configuration %0d, %0d routers, %0d endpoints, link_retry %0b, test %s",
        CfgSel, NumRouters, NumEp, Cfg.link_retry, test_name);
    failures = 0;
    case (test_name)
      "traffic": begin
        traffic = new(env);
        traffic.run();
      end
      "saturate": begin
        saturate = new(env);
        saturate.run();
      end
      "perf": begin
        perf = new(env);
        perf.run();
        failures += perf.errors;
      end
      "dateline": begin
        dateline = new(env);
        dateline.run();
        failures += dateline.errors;
      end
      "gating": begin
        gating = new(env, u_gate, NumRouters);
        gating.run();
        failures += gating.errors;
      end
      default: begin
        $error("unknown test %s", test_name);
        failures++;
      end
    endcase
    repeat (10) @(posedge clk);
    failures += env.errors + env.sb.errors + u_mon.err_count + u_gate.probe_errors;
    if (u_err_inj.per != 0) failures += inj_check();
    $display(
        "network bench: %0d packets checked, failures: %0d env, %0d scoreboard, %0d error events",
        env.sb.matched, env.errors, env.sb.errors, u_mon.err_count);
    if (clkgate_en) begin
      longint unsigned total;
      total = 0;
      for (int unsigned r = 0; r < NumRouters; r++) begin
        $display("network bench: router %0d clock gated off %0d cycles", r, gated_cycles[r]);
        total += gated_cycles[r];
      end
      $display("network bench: clock gating on, %0d gated router cycles in total", total);
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    if (!$value$plusargs("NET_MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    repeat (max_cycles) @(posedge clk);
    $error("global watchdog: %0d cycles without the end of the test", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
