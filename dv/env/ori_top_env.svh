// ori_top_env: the top-level environment. Builds, from the configuration object, an AXI
// manager agent on every MI (the AXI4-Lite manager at an AXI4-Lite MI), a memory-backed
// subordinate agent and a monitor on every SI (AXI4-Lite subordinate at an AXI4-Lite SI), a
// monitor on every MI for channel counts, the APB manager on the configuration port, the
// end-to-end scoreboard and the coverage collector. It runs the fabric's C driver over DPI
// (ori_drv_dpi_pkg, stepped way): each register access of the driver is one APB transfer of
// the APB agent (ori_top_apb_port), through ori_top_drv. The interrupt agent services
// irq_error_o and irq_timeout_o through the driver and feeds the error scoreboard, which
// predicts the effects of the injections of ori_top_inj_seq. It also owns the resets of the
// bench (ori_top_ctl_if) and a forward-progress watchdog.
class ori_top_env;

  ori_top_cfg cfg;
  ori_axi_manager mgr[MaxPorts];
  ori_axi_subordinate sub[MaxPorts];
  ori_axi_monitor mon_mi[MaxPorts];
  ori_axi_monitor mon_si[MaxPorts];
  ori_apb_manager apb;
  ori_top_apb_port port;
  ori_top_scoreboard sb;
  ori_top_cov cov;
  ori_top_drv drv;
  ori_top_err_sb esb;
  ori_top_irq_agent irq;
  virtual ori_top_ctl_if ctl;
  // Forward-progress watchdog: fails when no transaction completes for progress_limit NoC
  // cycles while some are open (0: off)
  int unsigned progress_limit;
  int unsigned last_progress;
  int unsigned max_stall;
  // Address map as programmed at bring-up
  bit [63:0] si_base[MaxPorts];  // a region of each SI
  bit [63:0] alias_base;  // region programmed by the driver, to the last SI
  int unsigned alias_region;
  bit [63:0] miss_base;  // unmapped block
  bit si_enabled[MaxPorts];  // destinations the virtual sequences may use
  int unsigned errors;

  localparam bit [63:0] BlockSize = 64'h1000_0000;

  function new(ori_top_cfg cfg);
    this.cfg = cfg;
    ctl      = cfg.ctl_vif;
    errors   = 0;
    cov      = new();
    g_cov    = cov;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      if (cfg.mi_lite[m]) begin
        ori_axi_lite_manager lm;
        lm     = new($sformatf("mi%0d", m), cfg.mi_vif[m], cfg.addr_w, cfg.data_w, cfg.user_w);
        mgr[m] = lm;
      end else begin
        mgr[m] =
            new($sformatf("mi%0d", m), cfg.mi_vif[m], cfg.addr_w, cfg.data_w, cfg.id_w, cfg.user_w);
      end
      mon_mi[m]        = new($sformatf("mi%0d_mon", m), cfg.mi_vif[m]);
      mon_mi[m].record = 1'b0;
      mgr[m].axi5      = cfg.mi_axi5[m];
      mon_mi[m].axi5   = cfg.mi_axi5[m];
      mon_mi[m].addr_w = cfg.addr_w;
      mon_mi[m].strb_w = cfg.data_w / 8;
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (cfg.si_lite[s]) begin
        ori_axi_lite_subordinate ls;
        ls     = new($sformatf("si%0d", s), cfg.si_vif[s], cfg.addr_w, cfg.data_w, cfg.user_w);
        sub[s] = ls;
      end else begin
        sub[s] =
            new($sformatf("si%0d", s), cfg.si_vif[s], cfg.addr_w, cfg.data_w, cfg.id_w, cfg.user_w);
      end
      mon_si[s]               = new($sformatf("si%0d_mon", s), cfg.si_vif[s]);
      si_enabled[s]           = 1'b1;
      sub[s].axi5             = cfg.si_axi5[s];
      mon_si[s].axi5          = cfg.si_axi5[s];
      mon_si[s].fabric_is_mgr = 1'b1;
      mon_si[s].addr_w        = cfg.addr_w;
      mon_si[s].strb_w        = cfg.data_w / 8;
    end
    apb    = new("apb", cfg.apb_vif);
    port   = new(apb);
    drv    = new(port, cfg.num_routers);
    sb     = new(cfg, cov, sub);
    esb    = new(cfg, cov, drv);
    sb.esb = esb;
    irq    = new(ctl, drv, esb, cov);
    for (int unsigned s = 0; s < cfg.num_si; s++) cov.is_si_ep[cfg.si_ep[s]] = 1'b1;
    progress_limit = 0;
    last_progress  = 0;
    max_stall      = 0;
    // The AXI5 choice of every endpoint (configuration constant) against the model's.
    foreach (cfg.mismatch[i]) fail(cfg.mismatch[i]);
    apply_knobs();
  endfunction

  function void fail(string msg);
    $error("env: %s", msg);
    errors++;
  endfunction

  // Copies the backpressure knobs of the configuration object into the agents.
  function void apply_knobs();
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      mgr[m].aw_valid_pct    = cfg.mgr_valid_pct;
      mgr[m].w_valid_pct     = cfg.mgr_valid_pct;
      mgr[m].ar_valid_pct    = cfg.mgr_valid_pct;
      mgr[m].b_ready_pct     = cfg.mgr_ready_pct;
      mgr[m].r_ready_pct     = cfg.mgr_ready_pct;
      mgr[m].max_outstanding = cfg.max_outstanding;
      mgr[m].partial_pct     = cfg.partial_pct;
      mgr[m].narrow_pct      = cfg.narrow_pct;
      mgr[m].id_max          = cfg.mi_lite[m] ? 0 : cfg.id_max;
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      sub[s].aw_ready_pct = cfg.sub_ready_pct;
      sub[s].w_ready_pct  = cfg.sub_ready_pct;
      sub[s].ar_ready_pct = cfg.sub_ready_pct;
      sub[s].b_valid_pct  = cfg.sub_valid_pct;
      sub[s].r_valid_pct  = cfg.sub_valid_pct;
      sub[s].lat_min      = cfg.sub_lat_min;
      sub[s].lat_max      = cfg.sub_lat_max;
      sub[s].r_interleave = cfg.sub_interleave && !cfg.si_lite[s];
    end
  endfunction

  // Starts every agent and the scoreboard loop.
  // The AXI agents and monitors take every rising edge of their port's clock from the port's
  // clock process (ori_top_port, through ori_top_env_pkg::port_edge and port_edge below), not
  // from a run() task of their own: a class process waiting on a virtual interface's clock is
  // woken to re-check its event at every evaluation step of the simulator, i.e. at every edge
  // of every clock of the bench, while a module process waits for its own clock only. The work
  // is the same: drive_idle() once here, as run() does at its start, then clock_edge() (the
  // body of run()'s loop) at every rising edge from the first one after this call, agent
  // before monitor, the order in which they were forked before. At one edge the agent and the
  // monitor of a port touch nothing of each other (the monitor only reads the interface, whose
  // new values the agent's nonblocking writes set after both ran). The port process resumes
  // after the environment's and the test's own class processes woken in the same time step,
  // so the order of the processes (and of their random draws) differs from before only where
  // an endpoint clock edge falls in one time step with another endpoint's, the NoC's or the
  // APB clock's edge, which the clocks' random phases make rare; a test whose log changes
  // with this order is seen by comparing its log before and after on its seed.
  task start();
    for (int unsigned m = 0; m < cfg.num_mi; m++) mgr[m].drive_idle();
    for (int unsigned s = 0; s < cfg.num_si; s++) sub[s].drive_idle();
    g_env = this;
    fork
      sb_loop();
      irq.run();
      progress_loop();
    join_none
  endtask

  // One rising edge of the clock of MI (is_mi) or SI port idx (see start()).
  function void port_edge(bit is_mi, int unsigned idx);
    if (is_mi) begin
      if (idx >= cfg.num_mi) return;
      mgr[idx].clock_edge();
      mon_mi[idx].clock_edge();
    end else begin
      if (idx >= cfg.num_si) return;
      sub[idx].clock_edge();
      mon_si[idx].clock_edge();
    end
  endfunction

  // Forward-progress watchdog (progress_limit set by the test).
  task progress_loop();
    int unsigned done_before;
    done_before = 0;
    forever begin
      @(posedge ctl.clk_noc);
      if (sb.n_txn != done_before || sb.pending() == 0) begin
        done_before   = sb.n_txn;
        last_progress = ctl.cycle;
      end
      if (ctl.cycle - last_progress > max_stall) max_stall = ctl.cycle - last_progress;
      if (progress_limit > 0 && ctl.cycle - last_progress > progress_limit) begin
        fail($sformatf(
             "watchdog: no transaction completed for %0d NoC cycles, %0d open",
             progress_limit,
             sb.pending()
             ));
        last_progress = ctl.cycle;
      end
    end
  endtask

  // Hands completed transactions to the scoreboard, SI side first so that a subordinate's
  // completion is recorded before the manager's response that follows it.
  task sb_loop();
    forever begin
      @(posedge ctl.clk_noc);
      for (int unsigned s = 0; s < cfg.num_si; s++) begin
        while (mon_si[s].done_q.size() > 0) sb.on_si_done(s, mon_si[s].done_q.pop_front());
      end
      for (int unsigned m = 0; m < cfg.num_mi; m++) begin
        while (mgr[m].done_q.size() > 0) sb.on_mi_done(m, mgr[m].done_q.pop_front());
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------
  task power_on_reset();
    ctl.rst_noc_n = 1'b0;
    ctl.rst_cfg_n = 1'b0;
    ctl.rst_ep_n  = '0;
    repeat (20) @(posedge ctl.clk_noc);
    // Release in a random order (any order is allowed).
    fork
      begin
        repeat ($urandom_range(5)) @(posedge ctl.clk_noc);
        ctl.rst_noc_n = 1'b1;
      end
      begin
        repeat ($urandom_range(5)) @(posedge ctl.clk_noc);
        ctl.rst_cfg_n = 1'b1;
      end
      begin
        repeat ($urandom_range(5)) @(posedge ctl.clk_noc);
        ctl.rst_ep_n = '1;
      end
    join
    apb.wait_reset();
    repeat (20) @(posedge ctl.clk_noc);
  endtask

  // Reset of the whole fabric under traffic: NoC reset with every endpoint reset, as an SoC
  // resets a fabric and its endpoints together. Open transactions are lost.
  task noc_reset(int unsigned cycles);
    ctl.rst_noc_n = 1'b0;
    ctl.rst_ep_n  = '0;
    repeat (4) @(posedge ctl.clk_noc);
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      mgr[m].clear();
      sb.drop_mi(m);
    end
    repeat (cycles) @(posedge ctl.clk_noc);
    ctl.rst_noc_n = 1'b1;
    ctl.rst_ep_n  = '1;
    repeat (20) @(posedge ctl.clk_noc);
  endtask

  // Reset of one endpoint (index in ascending router order); the rest keeps running.
  task ep_reset(int unsigned ep, int unsigned cycles);
    ctl.rst_ep_n[ep] = 1'b0;
    repeat (cycles) @(posedge ctl.clk_noc);
    ctl.rst_ep_n[ep] = 1'b1;
    repeat (20) @(posedge ctl.clk_noc);
  endtask

  // ------------------------------------------------------------------------------------------
  // Driver over DPI
  // ------------------------------------------------------------------------------------------
  task drv_call(input ori_drv_cmd_e cmd, input int a0, input int a1, input int a2, input int a3,
                input int a4, input int a5, output int rc, output int outs[4]);
    drv.call(cmd, a0, a1, a2, a3, a4, a5, rc, outs);
  endtask

  function void check_info(int idx, int exp, string what);
    if (ori_drv_fabric(idx) != exp) begin
      fail($sformatf(
           "driver read %s = %0d, the configuration has %0d", what, ori_drv_fabric(idx), exp));
    end
  endfunction

  // Bring-up through the driver (integration guide, "Bring-up"): identification and
  // configuration readback, up-down tables on ring and hybrid fabrics (computed, loaded and
  // verified by the driver), then the address map: on every MI the first region the reset map
  // leaves disabled is programmed (and read back by the driver) to map the first unmapped
  // 256 MiB block to the last SI; the model's map gets the same region.
  task bringup();
    int                 rc;
    int                 outs   [4];
    int                 dest;
    bit          [63:0] a;
    bit          [31:0] id;
    bit                 slverr;
    int unsigned        n0;
    n0 = port.accesses;
    // Identification register, read by the bench itself (register specification: "ORIN").
    apb.read(32'h000, id, slverr);
    if (slverr || id != 32'h4F52494E) fail($sformatf("ID reads 0x%08h (PSLVERR %0d)", id, slverr));
    for (int unsigned r = 0; r < ori_pkg::MaxRouters; r++) begin
      void'(ori_drv_set_endpoint(r, cfg.ep_kind[r]));
    end
    drv_call(OriDrvCmdBringup, 0, 0, 0, 0, 0, 0, rc, outs);
    if (rc != 0) fail($sformatf("driver bring-up: %s (%0d)", ori_drv_strerror(rc), rc));
    check_info(0, cfg.topo, "topology");
    check_info(1, cfg.routing, "routing");
    check_info(2, cfg.num_routers, "routers");
    check_info(3, cfg.mesh_x, "mesh x");
    check_info(4, cfg.mesh_y, "mesh y");
    check_info(5, cfg.ring_size, "ring size");
    check_info(6, cfg.num_ep, "endpoints");
    check_info(7, cfg.num_mi, "MIs");
    check_info(8, cfg.num_si, "SIs");
    // Reference address map of the model
    void'(ori_model_axi_reset_map(cfg.model_cfg));
    alias_region = 0;
    while (alias_region < 16 && ori_model_axi_region(
        cfg.model_cfg, alias_region, 3
    ) != 0) begin
      alias_region++;
    end
    alias_base = '1;
    miss_base  = '1;
    for (int unsigned b = 0; b < 16; b++) begin
      a = 64'(b) * BlockSize;
      if (ori_model_axi_match(
              cfg.model_cfg, longint'(a)
          ) != -2 || ori_model_axi_match(
              cfg.model_cfg, longint'(a + BlockSize - 1)
          ) != -2)
        continue;
      if (alias_base == '1) alias_base = a;
      else if (miss_base == '1) miss_base = a;
    end
    if (alias_region >= 16 || alias_base == '1 || miss_base == '1) begin
      fail("no free region or address block for the bring-up map");
      return;
    end
    dest = cfg.si_router[cfg.num_si-1];
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      drv_call(OriDrvCmdSetRegion, cfg.mi_router[m], alias_region, int'(alias_base),
               int'(alias_base + BlockSize - 1), dest, 1, rc, outs);
      if (rc != 0) begin
        fail($sformatf(
             "driver set_region on router %0d: %s (%0d)", cfg.mi_router[m], ori_drv_strerror(rc), rc
             ));
      end
    end
    void'(ori_model_axi_set_region(
        cfg.model_cfg,
        alias_region,
        longint'(alias_base),
        longint'(alias_base + BlockSize - 1),
        dest,
        1
    ));
    // Region 0 of the first MI reads back as the model's reset value.
    drv_call(OriDrvCmdGetRegion, cfg.mi_router[0], 0, 0, 0, 0, 0, rc, outs);
    if (rc != 0 || 32'(outs[0]) != 32'(ori_model_axi_region(
            cfg.model_cfg, 0, 0
        )) || 32'(outs[1]) != 32'(ori_model_axi_region(
            cfg.model_cfg, 0, 1
        )) || outs[2] != int'(ori_model_axi_region(
            cfg.model_cfg, 0, 2
        )) || (outs[3] != 0) != (ori_model_axi_region(
            cfg.model_cfg, 0, 3
        ) != 0)) begin
      fail($sformatf(
           "region 0 of router %0d reads %0h..%0h dest %0d en %0d (rc %0d)",
           cfg.mi_router[0],
           outs[0],
           outs[1],
           outs[2],
           outs[3],
           rc
           ));
    end
    // A region of every SI for the traffic
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      si_base[s] = '1;
      for (int unsigned i = 0; i < 16; i++) begin
        if (ori_model_axi_region(
                cfg.model_cfg, i, 3
            ) != 0 && ori_model_axi_region(
                cfg.model_cfg, i, 2
            ) == cfg.si_router[s]) begin
          si_base[s] = 64'(ori_model_axi_region(cfg.model_cfg, i, 0));
          break;
        end
      end
      if (si_base[s] == '1) fail($sformatf("no region maps to SI %0d", s));
    end
    $display("%0t BRINGUP done: %0d driver APB accesses, alias region %0d at 0x%0h to router %0d",
             $time, port.accesses - n0, alias_region, alias_base, dest);
  endtask

  // ------------------------------------------------------------------------------------------
  // Traffic helpers
  // ------------------------------------------------------------------------------------------
  function void send(int unsigned m, ori_axi_item it);
    mgr[m].send(it);
    sb.on_send(m, it);
  endfunction

  // Transactions queued or outstanding at manager m.
  function int unsigned queued(int unsigned m);
    return mgr[m].wr_pend.size() + mgr[m].rd_pend.size() + mgr[m].outstanding +
        ((mgr[m].cur_aw != null) ? 1 : 0) + ((mgr[m].cur_ar != null) ? 1 : 0);
  endfunction

  // Address window of manager m and AXI ID id inside the region of SI s (alias: the region
  // programmed at bring-up, last SI only). Writes of different managers, or of different IDs
  // of one manager, never overlap, so every byte's final value is determined.
  function bit [63:0] window(int unsigned s, int unsigned m, int unsigned id, bit use_alias);
    bit [63:0] base;
    base = (use_alias && s == cfg.num_si - 1) ? alias_base : si_base[s];
    return base + 64'(m) * 64'h0100_0000 + 64'(id) * 64'h4000;
  endfunction

  // Waits until every manager is idle and the scoreboard has nothing open; 0 on time-out.
  task automatic drain(int unsigned max_cycles, output bit ok);
    int unsigned n;
    bit          idle;
    n  = 0;
    ok = 1'b0;
    forever begin
      idle = (sb.pending() == 0);
      for (int unsigned m = 0; m < cfg.num_mi; m++)
      idle &= mgr[m].idle() && mgr[m].done_q.size() == 0;
      if (idle) begin
        ok = 1'b1;
        break;
      end
      if (n >= max_cycles) break;
      @(posedge ctl.clk_noc);
      n++;
    end
    if (!ok) begin
      fail($sformatf(
           "traffic did not drain within %0d NoC cycles: %0d transactions open",
           max_cycles,
           sb.pending()
           ));
      for (int unsigned m = 0; m < cfg.num_mi; m++) begin
        $display("  mi%0d: queued %0d outstanding %0d", m, queued(m), mgr[m].outstanding);
      end
    end
    repeat (50) @(posedge ctl.clk_noc);
  endtask

  // Check-bit cycles checked at the AXI5 ports, and the ports that carry the extensions.
  function void axi5_report();
    int unsigned n_mi;
    int unsigned n_si;
    int unsigned cyc;
    int unsigned bad;
    n_mi = 0;
    n_si = 0;
    cyc  = 0;
    bad  = 0;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      n_mi += cfg.mi_axi5[m];
      cyc += mon_mi[m].chk_cycles;
      bad += mon_mi[m].chk_errors;
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      n_si += cfg.si_axi5[s];
      cyc += mon_si[s].chk_cycles;
      bad += mon_si[s].chk_errors;
    end
    $display(
        "AXI5 %0d MIs and %0d SIs with the extensions: %0d cycles of check bits checked, %s%0d",
        n_mi, n_si, cyc, "wrong ", bad);
  endfunction

  // Totals of every agent and the scoreboard; 1 when nothing failed.
  function bit final_check();
    int unsigned agent_err;
    agent_err = 0;
    sb.final_check();
    for (int unsigned m = 0; m < cfg.num_mi; m++) agent_err += mgr[m].errors;
    for (int unsigned s = 0; s < cfg.num_si; s++) agent_err += sub[s].wlast_errors;
    // AXI5 check bits driven by the fabric (monitors of every AXI5 port)
    for (int unsigned m = 0; m < cfg.num_mi; m++) agent_err += mon_mi[m].chk_errors;
    for (int unsigned s = 0; s < cfg.num_si; s++) agent_err += mon_si[s].chk_errors;
    axi5_report();
    cov.report(cfg);
    return (errors == 0) && (sb.errors == 0) && (agent_err == 0) && (port.slverrs == 0) &&
        (esb.errors == 0) && (drv.errors == 0);
  endfunction

endclass
