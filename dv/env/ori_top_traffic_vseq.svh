// ori_top_traffic_vseq: constrained-random traffic virtual sequence. One thread per active
// manager sends txn_per_mi transactions, keeping at most cap of them queued or outstanding:
// reads and writes (write_pct), every burst shape the manager agent draws (FIXED, INCR, WRAP,
// 1 to 16 beats, narrow sizes, partial strobes), AXI IDs 0..id_max, destinations drawn from
// the SIs the environment enables (the region programmed at bring-up for the last SI half of
// the time), requests to an unmapped block (decerr_pct) and illegal bursts (slverr_pct, AXI4
// MIs only). pair_allowed[m][s] (default every pair) restricts the SIs of manager m. stop ends
// every thread after its current transaction.
// AXI5 (axi5_pct, axi5_kinds): that percent of the requests to an SI from an AXI5 manager carry
// one injection of a kind drawn from axi5_kinds (Axi5Kind* bits): WPOISON on random beats, a
// flipped WDATACHK bit (random beat and lane), a flipped AxADDRCHK bit (random address
// byte; requests to an SI only), or, on a read from an AXI5 subordinate, RPOISON on random
// beats or a flipped RDATACHK bit (random beat and lane) that the subordinate agent drives; the
// scoreboard predicts each from the model. Kinds that do not apply to a request are not drawn
// for it.
class ori_top_traffic_vseq;

  ori_top_env  env;
  bit          mi_active   [MaxPorts];
  bit          si_allowed  [MaxPorts];
  bit          pair_allowed[MaxPorts] [MaxPorts];
  int unsigned txn_per_mi;
  int unsigned write_pct;
  int unsigned decerr_pct;
  int unsigned slverr_pct;
  int unsigned cap;
  bit          stop;
  int unsigned sent;
  int unsigned axi5_pct;
  int unsigned axi5_kinds;
  int unsigned axi5_sent   [       5];

  localparam int unsigned Axi5KindWpoison = 1;
  localparam int unsigned Axi5KindWchk = 2;
  localparam int unsigned Axi5KindAddrChk = 4;
  localparam int unsigned Axi5KindRpoison = 8;
  localparam int unsigned Axi5KindRchk = 16;

  function new(ori_top_env env);
    this.env   = env;
    txn_per_mi = env.cfg.txn_per_mi;
    write_pct  = env.cfg.write_pct;
    decerr_pct = env.cfg.decerr_pct;
    slverr_pct = env.cfg.slverr_pct;
    cap        = env.cfg.max_outstanding + 2;
    stop       = 1'b0;
    sent       = 0;
    axi5_pct   = 0;
    axi5_kinds = 0;
    axi5_sent  = '{0, 0, 0, 0, 0};
    for (int unsigned m = 0; m < MaxPorts; m++) mi_active[m] = (m < env.cfg.num_mi);
    for (int unsigned s = 0; s < MaxPorts; s++) si_allowed[s] = (s < env.cfg.num_si);
    for (int unsigned m = 0; m < MaxPorts; m++) begin
      for (int unsigned s = 0; s < MaxPorts; s++) pair_allowed[m][s] = 1'b1;
    end
  endfunction

  function ori_axi_item gen(int unsigned m);
    ori_axi_manager mgr;
    ori_axi_item    it;
    bit             is_write;
    int unsigned    id;
    int unsigned    s;
    int unsigned    cand     [$];
    mgr      = env.mgr[m];
    is_write = ($urandom_range(99) < write_pct);
    id       = env.cfg.mi_lite[m] ? 0 : $urandom_range(env.cfg.id_max);
    for (int unsigned k = 0; k < env.cfg.num_si; k++) begin
      if (si_allowed[k] && env.si_enabled[k] && pair_allowed[m][k]) cand.push_back(k);
    end
    mgr.addr_base.delete();
    mgr.addr_span.delete();
    if ($urandom_range(99) < decerr_pct || cand.size() == 0) begin
      mgr.addr_base.push_back(env.miss_base + 64'(m) * 64'h0100_0000 + 64'(id) * 64'h4000);
    end else begin
      s = cand[$urandom_range(cand.size()-1)];
      mgr.addr_base.push_back(env.window(s, m, id, $urandom_range(1)));
    end
    mgr.addr_span.push_back(64'h4000);
    mgr.gen_illegal = !env.cfg.mi_lite[m] && ($urandom_range(99) < slverr_pct);
    it              = mgr.rand_burst(is_write);
    mgr.gen_illegal = 1'b0;
    it.id           = MaxIdW'(id);
    if (axi5_pct > 0 && env.cfg.mi_axi5[m] && $urandom_range(99) < axi5_pct) axi5_inject(m, it);
    return it;
  endfunction

  // One AXI5 injection on request it of manager m (see the class header).
  function void axi5_inject(int unsigned m, ori_axi_item it);
    int                                  dest;
    int                                  si;
    int unsigned                         cand  [$];
    int unsigned                         kind;
    int unsigned                         beat;
    int unsigned                         lane;
    bit                                  taken;
    bit                 [MaxPoisonW-1:0] ones;
    ori_axi_subordinate                  sub;
    dest = ori_model_axi_expect(
        env.cfg.model_cfg,
        longint'(it.addr),
        int'(it.len),
        int'(it.size),
        int'(it.burst),
        int'(env.cfg.mi_lite[m])
    );
    si = (dest >= 0) ? env.cfg.si_of_router(dest) : -1;
    sub = (si >= 0) ? env.sub[si] : null;
    taken = 1'b0;
    if (sub != null) taken = sub.r_poison_map.exists(it.addr) || sub.r_chk_beat.exists(it.addr);
    for (int unsigned k = 0; k < 5; k++) begin
      if ((axi5_kinds & (1 << k)) == 0) continue;
      // A local request (DECERR, illegal burst) takes WPOISON and WDATACHK errors only.
      if (it.is_write ? (k >= 3 || (si < 0 && k == 2)) : (k < 2 || si < 0)) continue;
      if (k >= 3 && (!env.cfg.si_axi5[si] || taken)) continue;
      cand.push_back(k);
    end
    if (cand.size() == 0) return;
    kind = cand[$urandom_range(cand.size()-1)];
    beat = $urandom_range(it.is_write ? it.w_beats - 1 : int'(it.len));
    lane = $urandom_range(env.cfg.data_w / 8 - 1);
    ones = MaxPoisonW'((1 << ori_model_axi5_poison_w(int'(env.cfg.data_w))) - 1);
    case (kind)
      0: begin
        for (int unsigned k = 0; k < it.w_beats; k++) begin
          it.wpoison.push_back(($urandom_range(3) == 0 || k == beat) ? ones : '0);
        end
      end
      1: begin
        for (int unsigned k = 0; k < it.w_beats; k++) begin
          it.wchk_flip.push_back((k == beat) ? MaxStrbW'(1) << lane : '0);
        end
      end
      2: it.addrchk_flip = MaxAddrChkW'(1) << $urandom_range(env.cfg.addr_w / 8 - 1);
      3: begin
        sub.r_poison_map[it.addr] = 16'(1 << beat) |
            (16'($urandom()) & 16'((1 << (it.len + 1)) - 1));
      end
      default: begin
        sub.r_chk_beat[it.addr]  = beat;
        sub.r_chk_lanes[it.addr] = MaxStrbW'(1) << lane;
      end
    endcase
    axi5_sent[kind]++;
  endfunction

  task automatic run_mi(int unsigned m);
    for (int unsigned n = 0; n < txn_per_mi && !stop; n++) begin
      while (env.queued(m) >= cap && !stop) @(posedge env.ctl.clk_noc);
      if (stop) break;
      env.send(m, gen(m));
      sent++;
      if ($urandom_range(3) == 0) @(posedge env.ctl.clk_noc);
    end
  endtask

  // Returns when every thread has finished (the outer fork isolates the wait from the agent
  // processes that the caller started).
  task run();
    fork
      begin
        for (int unsigned m = 0; m < env.cfg.num_mi; m++) begin
          automatic int unsigned mm = m;
          if (!mi_active[mm]) continue;
          fork
            run_mi(mm);
          join_none
        end
        wait fork;
      end
    join
  endtask

endclass
