// ori_mi_env: the MI bench's components (manager agent, AXI monitor, scoreboard, SI-side
// emulators, background traffic of the network bench) and their clock loop. Each rising edge
// runs, in order, the manager's step, the scoreboard's (accepted and completed transactions),
// the emulators' and the monitor's, so that a request is recorded before its packet can be
// matched. In reset every driver is idle.
class ori_mi_env;

  virtual ori_axi_if    axi_vif;
  virtual ori_ni_if     flit_vif;
  virtual ori_ni_ctl_if ctl_vif;
  ori_pkg::cfg_t        cfg;
  int                   cfg_idx;
  bit                   lite;
  bit                   mi_axi5;
  ori_ni_layout         lay;
  ori_axi_manager       mgr;
  ori_axi_monitor       mon;
  ori_mi_scoreboard     sb;
  // Unit mode: emu is the only emulator; network mode: one per SI, emu carries the knobs.
  ori_mi_si_emu         emu;
  ori_mi_si_emu         emus          [$];
  ori_mi_bg_traffic     bg;
  string                result_prefix;
  int unsigned          cycle;

  function new(virtual ori_axi_if axi_vif, virtual ori_ni_if flit_vif,
               virtual ori_ni_ctl_if ctl_vif, ori_pkg::cfg_t cfg, int cfg_idx, bit lite);
    ori_axi_lite_manager lm;
    this.axi_vif  = axi_vif;
    this.flit_vif = flit_vif;
    this.ctl_vif  = ctl_vif;
    this.cfg      = cfg;
    this.cfg_idx  = cfg_idx;
    this.lite     = lite;
    mi_axi5       = 1'b0;
    lay           = new(cfg.flit_data_w, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
    if (lite) begin
      lm  = new("mgr", axi_vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
      mgr = lm;
    end else begin
      mgr = new("mgr", axi_vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_id_w, cfg.axi_user_w);
    end
    mgr.record_acc = 1'b1;
    mon            = new("mon", axi_vif);
    mon.record     = 1'b0;
    sb             = new(mgr, lay, cfg_idx, lite, cfg.mi_outstanding);
    emu            = new(flit_vif, sb, lay);
    emus.push_back(emu);
    bg            = new(cfg);
    result_prefix = lite ? "mi_lite" : "mi";
    result_prefix = {result_prefix, fabric_name()};
  endfunction

  // The MI's router: with the AXI5 extensions there (the model's ori_model_axi5_on), the
  // manager records RPOISON, the monitor checks RDATACHK on every R beat and the scoreboard
  // expects RPOISON with RRESP as received for a beat that arrives poisoned.
  function void set_node(int node);
    mi_axi5           = !lite && ori_model_axi5_dpi_pkg::ori_model_axi5_on(cfg_idx, node) != 0;
    mgr.axi5          = mi_axi5;
    mon.axi5          = mi_axi5;
    mon.fabric_is_mgr = 1'b0;
    mon.addr_w        = cfg.axi_addr_w;
    mon.strb_w        = cfg.axi_data_w / 8;
    sb.mi_axi5        = mi_axi5;
  endfunction

  // Suffix of the RESULT names: the fabric of the configuration.
  function string fabric_name();
    string name;
    name = (cfg.topo == ori_pkg::TopoHybrid) ? "_hub" : "_edge";
    return name;
  endfunction

  // Network mode: one emulator per SI flit port (call for each, in ascending node order; the
  // first replaces the unit-mode emulator and carries the knobs).
  function void add_si(virtual ori_ni_if vif, int si_node, int mi_node);
    ori_mi_si_emu e;
    e         = new(vif, sb, lay);
    e.my_node = si_node;
    e.mi_node = mi_node;
    if (emus[0].my_node < 0) begin
      emus.delete();
      emu = e;
    end
    emus.push_back(e);
    result_prefix = {"mi_net", fabric_name()};
  endfunction

  // Copies the knobs of emu to the other emulators; poison is not carried through the network.
  function void sync_knobs();
    foreach (emus[i]) begin
      emus[i].inj_ready_pct   = emu.inj_ready_pct;
      emus[i].ej_valid_pct    = emu.ej_valid_pct;
      emus[i].lat_min         = emu.lat_min;
      emus[i].lat_max         = emu.lat_max;
      emus[i].err_resp_pct    = emu.err_resp_pct;
      emus[i].resp_change_pct = emu.resp_change_pct;
      emus[i].hold            = emu.hold;
      if (emus[i].my_node >= 0) begin
        emus[i].poison_b_pct = 0;
        emus[i].poison_r_pct = 0;
        emus[i].trunc_pct    = 0;
      end else begin
        emus[i].poison_b_pct = emu.poison_b_pct;
        emus[i].poison_r_pct = emu.poison_r_pct;
        emus[i].trunc_pct    = emu.trunc_pct;
      end
    end
  endfunction

  // Request packets received by all emulators since their counters were reset.
  function int unsigned n_req();
    int unsigned n;
    n = 0;
    foreach (emus[i]) n += emus[i].n_req;
    return n;
  endfunction

  function void reset_counts();
    foreach (emus[i]) emus[i].reset_counts();
  endfunction

  task run();
    bg.start();
    mgr.drive_idle();
    foreach (emus[i]) emus[i].drive_idle();
    forever begin
      @(posedge axi_vif.clk_i);
      cycle++;
      if (!ctl_vif.rst_n) begin
        mgr.drive_idle();
        foreach (emus[i]) emus[i].drive_idle();
        continue;
      end
      sync_knobs();
      mgr.step();
      sb.step();
      foreach (emus[i]) emus[i].step();
      mon.step();
    end
  endtask

  // Forgets every transaction (after a reset of the MI).
  function void clear();
    mgr.clear();
    sb.clear();
    foreach (emus[i]) emus[i].clear();
    mon.clear();
    bg.clear();
  endfunction
  function bit idle();
    bit result;
    result = mgr.idle() && sb.idle();
    foreach (emus[i]) result &= emus[i].idle();
    return result;
  endfunction

  function int unsigned errors();
    int unsigned n;
    n = mgr.errors + sb.errors + mon.chk_errors;
    foreach (emus[i]) n += emus[i].errors;
    n += bg.errors;
    return n;
  endfunction

  // Sets the backpressure knobs of every channel: valid and ready chances in percent.
  function void set_pressure(int unsigned pct);
    mgr.aw_valid_pct = pct;
    mgr.w_valid_pct  = pct;
    mgr.ar_valid_pct = pct;
    mgr.b_ready_pct  = pct;
    mgr.r_ready_pct  = pct;
    foreach (emu.inj_ready_pct[c]) emu.inj_ready_pct[c] = pct;
    emu.ej_valid_pct = pct;
  endfunction

endclass
