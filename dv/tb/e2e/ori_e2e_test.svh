// ori_e2e_test: end-to-end stimulus. Every MI of the configuration has an AXI manager agent
// (AXI4-Lite agent on an MI-Lite), every SI a memory-backed subordinate agent (AXI4-Lite on an
// SI-Lite) answering with ori_si_resp_map. Each phase queues random transactions at every
// manager: bursts of every type, length, size and strobe pattern, many IDs, to every SI
// (all-to-all), plus addresses outside the map (DECERR) and illegal bursts (SLVERR); the
// reference model (ori_model_axi_expect) gives each transaction's outcome. Each manager owns a
// window per SI; a phase writes fresh 256-byte slots of one half of it and reads the other
// half, so ori_e2e_scoreboard predicts every response exactly. Phases vary the backpressure,
// the W-before-AW mode of the managers and slow subordinate read data (which backs requests
// up on VC2 while W packets move on VC1). Modes (+e2e_test=): random, lite (traffic only to
// the AXI4-Lite SIs, with exclusive accesses), timeout (a checked phase; then, with a limit of
// 20 ticks of 16 cycles, a read and a write that an AXI4 subordinate takes and never answers:
// the MI answers each SLVERR, len + 1 R beats with RLAST, between 19 and 21 tick periods and a
// network margin after its address handshake, one timeout event at that MI and no late_drop;
// after two more limits a checked phase with the default limit, with no further timeout
// event; that manager sends nothing more to that subordinate, whose two IDs stay outstanding).
class ori_e2e_test;

  ori_pkg::cfg_t         cfg;
  int unsigned           cfg_idx;
  ori_e2e_scoreboard     sb;
  ori_axi_manager        mgrs                                                                [$];
  int unsigned           mgr_router                                                          [$];
  bit                    mgr_lite                                                            [$];
  ori_axi_subordinate    subs                                                                [$];
  int unsigned           sub_router                                                          [$];
  bit                    sub_lite                                                            [$];
  int unsigned           wslot[int];  // next write slot per manager * 32 + SI router
  virtual ori_axi_if     clk_vif;
  int unsigned           n_sent;
  bit                    lite_only;
  virtual ori_e2e_ctl_if ctl;
  int unsigned           mgr_ep                                                              [$];
  int unsigned           sub_ep                                                              [$];
  bit                    excl[int];  // manager * 64 + subordinate: pairs that get no traffic
  int unsigned           n_ep;
  // AXI5: a monitor on every port with the extensions (ori_model_axi5_on), checking the check
  // bits the fabric drives there (RDATACHK at an MI; AWADDRCHK, ARADDRCHK, WDATACHK at an SI).
  ori_axi_monitor        chk_mons                                                            [$];

  function new(ori_pkg::cfg_t noc_cfg, int unsigned noc_cfg_idx, virtual ori_e2e_ctl_if ctl_vif);
    ctl       = ctl_vif;
    n_ep      = 0;
    cfg       = noc_cfg;
    cfg_idx   = noc_cfg_idx;
    sb        = new(noc_cfg.axi_data_w);
    n_sent    = 0;
    lite_only = 1'b0;
  endfunction

  // Registers the AXI port of the endpoint at router r.
  function void add_ep(int unsigned r, virtual ori_axi_if vif);
    ori_axi_manager      m;
    ori_axi_lite_manager ml;
    ori_si_sub           s;
    ori_si_lite_sub      sl;
    ori_axi_monitor      mon;
    bit                  axi5;
    if (clk_vif == null) clk_vif = vif;
    axi5 = ori_model_axi5_dpi_pkg::ori_model_axi5_on(int'(cfg_idx), int'(r)) != 0 &&
        cfg.ep[r] != ori_pkg::EpMiAxiLite && cfg.ep[r] != ori_pkg::EpSiAxiLite;
    if (axi5) begin
      mon               = new($sformatf("chk%0d", r), vif);
      mon.record        = 1'b0;
      mon.axi5          = 1'b1;
      mon.fabric_is_mgr = ori_pkg::is_si(cfg.ep[r]);
      mon.addr_w        = cfg.axi_addr_w;
      mon.strb_w        = cfg.axi_data_w / 8;
      chk_mons.push_back(mon);
    end
    if (ori_pkg::is_mi(cfg.ep[r])) begin
      if (cfg.ep[r] == ori_pkg::EpMiAxiLite) begin
        ml = new($sformatf("mi%0d", r), vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
        m  = ml;
      end else begin
        m = new($sformatf("mi%0d", r), vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_id_w,
                cfg.axi_user_w);
      end
      m.axi5 = axi5;
      mgrs.push_back(m);
      mgr_ep.push_back(n_ep);
      mgr_router.push_back(r);
      mgr_lite.push_back(cfg.ep[r] == ori_pkg::EpMiAxiLite);
    end else if (ori_pkg::is_si(cfg.ep[r])) begin
      if (cfg.ep[r] == ori_pkg::EpSiAxiLite) begin
        sl = new($sformatf("si%0d", r), vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
        subs.push_back(sl);
        sb.subs[r] = sl;
      end else begin
        s = new($sformatf("si%0d", r), vif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_id_w,
                cfg.axi_user_w);
        s.axi5 = axi5;
        subs.push_back(s);
        sb.subs[r] = s;
      end
      sub_router.push_back(r);
      sub_ep.push_back(n_ep);
      sub_lite.push_back(cfg.ep[r] == ori_pkg::EpSiAxiLite);
    end
    n_ep++;
  endfunction

  function int unsigned errors();
    int unsigned e;
    e = sb.errors;
    foreach (mgrs[i]) e += mgrs[i].errors;
    foreach (subs[i]) e += subs[i].wlast_errors;
    foreach (chk_mons[i]) begin
      e += chk_mons[i].chk_errors;
      if (chk_mons[i].chk_cycles == 0 && (chk_mons[i].n_r != 0 || chk_mons[i].n_aw != 0 ||
                                          chk_mons[i].n_ar != 0)) begin
        $error("axi5: %s saw traffic but checked no check bits", chk_mons[i].name);
        e++;
      end
    end
    return e;
  endfunction

  function int unsigned max_strb();
    return cfg.axi_data_w / 8;
  endfunction

  function int unsigned max_size();
    return $clog2(cfg.axi_data_w / 8);
  endfunction

  // Base address of the first enabled region of the reset map that leads to router r.
  function bit [63:0] region_base(int unsigned r);
    for (int unsigned i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      if (cfg.addr_map[i].enable && 32'(cfg.addr_map[i].dest) == r) begin
        return cfg.addr_map[i].base << ori_pkg::RegionPageOffW;  // page number to address
      end
    end
    $fatal(1, "no region leads to router %0d", r);
    return 0;
  endfunction

  function int model_expect(ori_axi_item it, bit mi_lite);
    return ori_model_axi_expect(int'(cfg_idx), longint'(it.addr), int'(it.len), int'(it.size),
                                int'(it.burst), int'(mi_lite));
  endfunction

  // Burst shape inside a 256-byte slot at slot_base (never crossing 4 KiB).
  function void shape(ori_axi_item it, bit [63:0] slot_base, bit mi_lite);
    int unsigned bytes;
    int unsigned total;
    int unsigned off;
    if (mi_lite) begin
      it.id    = '0;
      it.len   = 8'd0;
      it.size  = 3'(max_size());
      it.burst = ori_pkg::AxiBurstIncr;
      off      = $urandom_range(255) & ~(max_strb() - 1);
      it.addr  = slot_base + 64'(off);
      return;
    end
    it.id    = MaxIdW'($urandom_range(15));
    it.burst = 2'($urandom_range(2));
    it.size  = ($urandom_range(99) < 60) ? 3'(max_size()) : 3'($urandom_range(max_size()));
    if (it.burst == ori_pkg::AxiBurstWrap) it.len = 8'((2 << $urandom_range(3)) - 1);
    else it.len = 8'($urandom_range(15));
    bytes = 1 << it.size;
    total = bytes * it.beats();
    if (it.burst == ori_pkg::AxiBurstIncr) off = $urandom_range(256 - total);
    else if (it.burst == ori_pkg::AxiBurstWrap) off = $urandom_range(255) & ~(bytes - 1);
    else off = $urandom_range(256 - bytes);
    it.addr = slot_base + 64'(off);
  endfunction

  // One transaction of manager m in phase p.
  function ori_e2e_txn gen(int unsigned m, int unsigned p);
    ori_axi_item        it;
    ori_e2e_txn         t;
    int unsigned        si;
    int unsigned        r;
    int unsigned        area;
    int unsigned        slot;
    int unsigned        pick;
    int                 code;
    bit                 lite_si;
    bit          [63:0] base;
    it          = new();
    it.is_write = 1'($urandom_range(1));
    it.cache    = 4'($urandom());
    it.prot     = 3'($urandom());
    it.qos      = 4'($urandom());
    it.region   = 4'($urandom());
    it.user     = MaxUserW'($urandom()) & ((MaxUserW'(1) << cfg.axi_user_w) - 1);
    it.lock     = 1'b0;
    pick        = $urandom_range(99);
    if (pick < 4 && !lite_only) begin
      // Outside every region of the map.
      shape(it, 64'hF000_0000 | (64'($urandom_range(4095)) << 8), mgr_lite[m]);
      code = model_expect(it, mgr_lite[m]);
      if (it.is_write) mgrs[m].fill_beats(it, 1'b0);
      t = new(it, m, code, 1'b0);
      return t;
    end
    do begin
      si = $urandom_range(subs.size() - 1);
    end while ((lite_only && !sub_lite[si]) || excl.exists(
        m * 64 + si
    ));
    r       = sub_router[si];
    lite_si = sub_lite[si];
    if (lite_si && $urandom_range(99) < 12) it.lock = 1'b1;
    area = it.is_write ? (p % 2) : (1 - p % 2);
    if (it.is_write && it.lock) area = 2;
    if (it.is_write) begin
      if (!wslot.exists(m * 32 + r)) wslot[m*32+r] = 0;
      slot = wslot[m*32+r]++;
    end else begin
      slot = $urandom_range(255);
    end
    base = region_base(r) + (64'(m) << 21) + (64'(area) << 19) + (64'(slot) << 8);
    shape(it, base, mgr_lite[m]);
    // Exclusive accesses only where the subordinate answers OKAY (pages 0x0 to 0xB).
    if (it.lock && it.addr[11:8] >= 4'hC) it.lock = 1'b0;
    if (pick < 7 && !mgr_lite[m] && !lite_only) begin
      // An illegal burst (one legality rule broken), answered SLVERR by the MI.
      mgrs[m].make_illegal(it);
      code = model_expect(it, mgr_lite[m]);
      if (code != ExpectSlverr) return gen(m, p);
      if (it.is_write) mgrs[m].fill_beats(it, 1'b0);
      t = new(it, m, code, 1'b0);
      return t;
    end
    code = model_expect(it, mgr_lite[m]);
    if (code != int'(r)) begin
      sb.fail($sformatf(
              "reference model sends %s to %0d, the bench's map to %0d", it.sprint(), code, r));
    end
    if (it.is_write) mgrs[m].fill_beats(it, $urandom_range(99) < 30);
    t        = new(it, m, code, lite_si);
    t.no_mem = it.is_write && it.lock;
    return t;
  endfunction

  function void knobs(int unsigned mode);
    foreach (mgrs[i]) begin
      mgrs[i].w_before_aw  = (mode >= 1) && 1'($urandom_range(1));
      mgrs[i].aw_valid_pct = (mode == 0) ? 100 : $urandom_range(100, 40);
      mgrs[i].w_valid_pct  = (mode == 0) ? 100 : $urandom_range(100, 40);
      mgrs[i].ar_valid_pct = (mode == 0) ? 100 : $urandom_range(100, 40);
      mgrs[i].b_ready_pct  = (mode == 0) ? 100 : (mode == 3) ? 20 : $urandom_range(100, 40);
      mgrs[i].r_ready_pct  = (mode == 0) ? 100 : (mode == 3) ? 20 : $urandom_range(100, 40);
    end
    foreach (subs[i]) begin
      subs[i].aw_ready_pct = (mode == 0) ? 100 : (mode == 3) ? 25 : $urandom_range(100, 40);
      subs[i].w_ready_pct  = (mode == 0) ? 100 : (mode == 3) ? 25 : $urandom_range(100, 40);
      subs[i].ar_ready_pct = (mode == 0) ? 100 : (mode == 3) ? 25 : $urandom_range(100, 40);
      subs[i].b_valid_pct  = (mode == 0) ? 100 : $urandom_range(100, 40);
      subs[i].r_valid_pct  = (mode == 0) ? 100 : (mode == 2) ? 10 : $urandom_range(100, 40);
      subs[i].lat_min      = 0;
      subs[i].lat_max      = (mode == 0) ? 0 : (mode == 2) ? 60 : $urandom_range(20);
    end
  endfunction

  task run_phase(int unsigned p, int unsigned per_mgr, int unsigned mode);
    ori_e2e_txn  t;
    int unsigned waited;
    bit          busy;
    knobs(mode);
    wslot.delete();
    foreach (mgrs[m]) begin
      for (int unsigned i = 0; i < per_mgr; i++) begin
        t = gen(m, p);
        sb.phase_q.push_back(t);
        mgrs[m].send(t.it);
        n_sent++;
      end
    end
    waited = 0;
    do begin
      repeat (100) @(posedge clk_vif.clk_i);
      waited += 100;
      busy = 1'b0;
      foreach (mgrs[m]) if (!mgrs[m].idle()) busy = 1'b1;
    end while (busy && waited < 400000);
    if (busy) begin
      foreach (mgrs[m]) begin
        if (!mgrs[m].idle()) begin
          sb.fail($sformatf(
                  "phase %0d: manager at router %0d not idle after %0d cycles (%0d outstanding)",
                  p,
                  mgr_router[m],
                  waited,
                  mgrs[m].outstanding
                  ));
        end
      end
    end
    repeat (50) @(posedge clk_vif.clk_i);
    sb.check_phase($sformatf("phase %0d (mode %0d, cycle %0d)", p, mode, clk_vif.cycle));
  endtask

  // Starts the agents (before reset is released, so that every valid is driven low).
  function void start();
    foreach (mgrs[i]) begin
      automatic int unsigned k = i;
      fork
        mgrs[k].run();
      join_none
    end
    foreach (subs[i]) begin
      automatic int unsigned k = i;
      fork
        subs[k].run();
      join_none
    end
    foreach (chk_mons[i]) begin
      automatic int unsigned k = i;
      fork
        chk_mons[k].run();
      join_none
    end
  endfunction

  virtual task run(string test_mode);
    lite_only = (test_mode == "lite");
    while (!clk_vif.rst_ni) @(posedge clk_vif.clk_i);
    repeat (5) @(posedge clk_vif.clk_i);
    if (test_mode == "timeout") begin
      run_timeout();
      return;
    end
    for (int unsigned p = 0; p < 8; p++) begin
      run_phase(p, lite_only ? 40 : 60, (p == 0) ? 0 : (p % 4 == 2) ? 2 : (p % 4 == 3) ? 3 : 1);
    end
    $display("end to end: %0d transactions, %0d answered by the MI, %0d R response changes",
             n_sent, sb.n_local, sb.n_rsplit);
  endtask

  // A read and a write that the subordinate never answers, through the network.
  task run_timeout();
    localparam int unsigned Period = 16;
    localparam int unsigned Limit = 20;
    ori_axi_item it;
    int          m;
    int          si;
    int unsigned e;
    int unsigned t0;
    int unsigned d0;
    int unsigned waited;
    int          dt;
    run_phase(0, 30, 0);
    m  = -1;
    si = -1;
    foreach (mgrs[i]) if (m < 0 && !mgr_lite[i]) m = i;
    foreach (subs[i]) if (si < 0 && !sub_lite[i]) si = i;
    if (m < 0 || si < 0) begin
      sb.fail("timeout: no AXI4 manager or no AXI4 subordinate in the configuration");
      return;
    end
    e                     = mgr_ep[m];
    ctl.prescale          = Period - 1;
    ctl.timeout_limit     = ori_pkg::TimeoutW'(Limit);
    // The SI's own subordinate timeout is off here, so that the MI's timeout answers (the SI's
    // fence has its own tests).
    ctl.sub_timeout_limit = '0;
    for (int dir = 0; dir < 2; dir++) begin
      it          = new();
      it.is_write = (dir == 1);
      it.id       = MaxIdW'(5);
      it.len      = 8'd3;
      it.size     = 3'(max_size());
      it.burst    = ori_pkg::AxiBurstIncr;
      it.addr     = region_base(sub_router[si]) + (64'(m) << 21) + (64'd3 << 19) + (64'(dir) << 8);
      if (it.is_write) mgrs[m].fill_beats(it, 1'b0);
      subs[si].mute[it.addr] = 1'b1;
      t0                     = ctl.n_timeout[e];
      d0                     = ctl.n_late_drop[e];
      mgrs[m].send(it);
      waited = 0;
      while (!it.done && waited < 20000) begin
        @(posedge clk_vif.clk_i);
        waited++;
      end
      repeat (100) @(posedge clk_vif.clk_i);
      if (!it.done) begin
        sb.fail($sformatf("timeout: %s never answered", it.sprint()));
        continue;
      end
      dt = int'(it.t_first) - int'(it.t_addr);
      $display("timeout: %s answered %0d cycles after its address handshake (limit %0d x %0d)",
               it.sprint(), dt, Limit, Period);
      if (dt < int'((Limit - 1) * Period) || dt > int'((Limit + 1) * Period + 300)) begin
        sb.fail($sformatf(
                "timeout: %s answered after %0d cycles, window %0d .. %0d",
                it.sprint(),
                dt,
                (Limit - 1) * Period,
                (Limit + 1) * Period + 300
                ));
      end
      foreach (it.resp[k]) begin
        if (it.resp[k] != ori_pkg::AxiRespSlverr) begin
          sb.fail($sformatf(
                  "timeout: %s beat %0d answered %0d, expected SLVERR", it.sprint(), k, it.resp[k]
                  ));
        end
      end
      if (it.resp.size() != (it.is_write ? 1 : it.beats())) begin
        sb.fail($sformatf("timeout: %s: %0d responses", it.sprint(), it.resp.size()));
      end
      if (ctl.n_timeout[e] - t0 != 1 || ctl.n_late_drop[e] != d0) begin
        sb.fail($sformatf(
                "timeout: %s: %0d timeout and %0d late_drop events at the MI, expected 1 and 0",
                it.sprint(),
                ctl.n_timeout[e] - t0,
                ctl.n_late_drop[e] - d0
                ));
      end
    end
    if (subs[si].n_muted != 2) begin
      sb.fail($sformatf(
              "timeout: the subordinate held back %0d transactions, 2 planned", subs[si].n_muted));
    end
    // The subordinate's never-answered transactions stay outstanding for their IDs {source,
    // tag} at its AXI port (its protocol checker would take a later same-ID response for
    // theirs), so this manager sends it nothing more.
    repeat (3 * Limit * Period) @(posedge clk_vif.clk_i);
    ctl.prescale      = 63;
    ctl.timeout_limit = ori_pkg::TimeoutW'(1000);
    t0                = ctl.total(ctl.n_timeout);
    excl[m*64+si]     = 1'b1;
    run_phase(1, 40, 1);
    if (ctl.total(ctl.n_timeout) != t0) begin
      sb.fail("timeout: timeout events in the phase after the held-back transactions");
    end
  endtask

endclass
