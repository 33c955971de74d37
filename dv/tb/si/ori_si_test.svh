// ori_si_test: stimulus of the SI bench. Acts as the manager interfaces of the configuration
// (every MI node is a source): builds transactions, sends their request packets on VC2 and
// their W packets on VC1 through ori_si_flit_drv (never more than Cfg.mi_outstanding
// transactions outstanding per source, as an MI guarantees), and checks at every quiescence
// with ori_si_scoreboard. Modes (+si_test=):
//   random    random bursts of every shape and strobe from all sources, random VC2 holds (W
//             ahead of its AW), response changes inside reads, poisoned and truncated W
//             packets, backpressure on every channel with knobs redrawn between phases
//   directed  W before AW with VC2 held, poisoned W beats, truncated W packets, poisoned AW
//             heads, 16 outstanding reads and writes, the sweep of every burst shape and size,
//             heavy backpressure
//   reset     reset asserted under traffic, then a checked phase from the fresh state
//   lite      AXI4-Lite SI: split bursts, worst write response, R beats, exclusive accesses,
//             checked against a reference memory (ori_si_scoreboard::check_lite)
//   wfull     whole-burst W acceptance: the subordinate holds WREADY low while writes (16
//             beats and 1 to 4 beats) and reads arrive; a W packet whose head was taken is
//             taken to its tail without a stall, a W head then waits on VC1, every read
//             completes; WREADY is then raised and everything completes
// Every transaction takes a slot of its source's outstanding table, with the slot's epoch
// (ori_si_scoreboard keeps them as the MIs would). The pairing, fence and quiesce tests extend
// this class (one per file) and override run_mode.
class ori_si_test;

  ori_pkg::cfg_t cfg;
  int unsigned node_id;
  bit lite;
  virtual ori_ni_ctl_if tvif;
  virtual ori_ni_if nvif;
  virtual ori_axi_if avif;
  ori_ni_layout lay;
  ori_si_flit_drv drv;
  ori_ni_sink sink;
  ori_axi_subordinate sub;
  // AXI5 (the SI's router has the extensions, AXI4 only): the subordinate agent records
  // WPOISON and chk_mon checks AWADDRCHK, ARADDRCHK and WDATACHK on the SI's outputs.
  bit axi5;
  ori_axi_monitor chk_mon;
  static int cfg_sel = 0;  // configuration index, set by the bench's top
  ori_si_scoreboard sb;
  int unsigned srcs[$];
  int unsigned serial;
  int unsigned pois_os[int];
  bit stop;
  bit vc2_toggle;
  int unsigned next_wslot;
  // AXI4-Lite reference memory and the write slots whose contents are known
  bit [7:0] ref_mem[bit [63:0]];
  int unsigned clean_slots[$];
  int unsigned n_txn;
  int last_wr_os_max;
  int last_rd_os_max;
  int unsigned n_poison_w;
  int unsigned n_trunc_w;
  int unsigned n_aw_poison;
  int unsigned max_mid_stall;
  int unsigned n_w_heads;
  bit aw_first;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned node, bit is_lite, virtual ori_ni_ctl_if tb_vif,
               virtual ori_ni_if ni_vif, virtual ori_axi_if axi_vif);
    ori_si_sub      s4;
    ori_si_lite_sub sl;
    cfg     = noc_cfg;
    node_id = node;
    lite    = is_lite;
    tvif    = tb_vif;
    nvif    = ni_vif;
    avif    = axi_vif;
    lay     = ori_ni_layout::from_cfg(cfg);
    drv     = new(nvif);
    sink    = new("si_sink", nvif, node_id);
    if (lite) begin
      sl  = new("si_lite_sub", avif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
      sub = sl;
    end else begin
      s4  = new("si_sub", avif, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_id_w, cfg.axi_user_w);
      sub = s4;
    end
    sb = new(cfg, lay, nvif, avif, sink, sub, lite);
    axi5 = !lite && ori_model_axi5_dpi_pkg::ori_model_axi5_on(cfg_sel, int'(node)) != 0;
    ori_si_txn::axi5_si = axi5;
    ori_si_txn::fpb = lay.flits_per_beat();
    sub.axi5 = axi5;
    chk_mon = new("si_chk_mon", avif);
    chk_mon.record = 1'b0;
    chk_mon.axi5 = axi5;
    chk_mon.fabric_is_mgr = 1'b1;
    chk_mon.addr_w = cfg.axi_addr_w;
    chk_mon.strb_w = cfg.axi_data_w / 8;
    for (int unsigned r = 0; r < ori_pkg::num_routers(cfg); r++) begin
      if (ori_pkg::is_mi(cfg.ep[r])) srcs.push_back(r);
    end
    serial        = 0;
    stop          = 1'b0;
    vc2_toggle    = 1'b0;
    next_wslot    = 0;
    n_txn         = 0;
    n_poison_w    = 0;
    n_trunc_w     = 0;
    n_aw_poison   = 0;
    max_mid_stall = 0;
    n_w_heads     = 0;
    aw_first      = 1'b0;
  endfunction

  function int unsigned errors();
    int unsigned n;
    n = sb.errors + sink.framing_errors + chk_mon.chk_errors;
    if (axi5) begin
      $display("axi5: AWADDRCHK, ARADDRCHK and WDATACHK checked in %0d cycles, %0d wrong",
               chk_mon.chk_cycles, chk_mon.chk_errors);
      if (chk_mon.chk_cycles == 0) begin
        $error("axi5: the SI's check bits were never checked");
        n++;
      end
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------------------------
  function int unsigned max_size();
    return $clog2(cfg.axi_data_w / 8);
  endfunction

  function bit [63:0] slot_addr(int unsigned slot);
    return (64'(node_id & 7) << 28) | (64'(slot) << 8);
  endfunction

  // A random burst inside the 256-byte slot (never crossing 4 KiB): any type, length and size.
  function ori_si_txn gen(int unsigned src, bit is_write, int unsigned slot, int burst = -1,
                          int size = -1, int len = -1, int partial = -1);
    ori_si_txn   t;
    int unsigned bytes;
    int unsigned total;
    int unsigned off;
    bit          holes;
    t          = new();
    t.src      = src;
    t.is_write = is_write;
    t.tag      = 4'($urandom_range(15));
    t.burst    = (burst >= 0) ? 2'(burst) : 2'($urandom_range(2));
    if (size >= 0) t.size = 3'(size);
    else t.size = ($urandom_range(99) < 60) ? 3'(max_size()) : 3'($urandom_range(max_size()));
    if (len >= 0) t.len = 8'(len);
    else if (t.burst == ori_pkg::AxiBurstWrap) t.len = 8'((2 << $urandom_range(3)) - 1);
    else t.len = 8'($urandom_range(15));
    bytes = 1 << t.size;
    total = bytes * t.beats();
    if (t.burst == ori_pkg::AxiBurstIncr) off = $urandom_range(256 - total);
    else if (t.burst == ori_pkg::AxiBurstWrap) off = $urandom_range(255) & ~(bytes - 1);
    else off = $urandom_range(256 - bytes);
    t.addr  = slot_addr(slot) + 64'(off);
    t.lock  = ($urandom_range(99) < 10);
    t.cache = 4'($urandom());
    t.prot  = 3'($urandom());
    t.qos   = 4'($urandom());
    t.user  = 8'($urandom()) & ((8'd1 << cfg.axi_user_w) - 1);
    if (lite && t.lock && (slot & 15) >= 12) t.lock = 1'b0;
    holes = (partial >= 0) ? partial[0] : ($urandom_range(99) < 30);
    for (int unsigned k = 0; k < t.beats(); k++) begin
      bit [MaxStrbW-1:0] lanes;
      lanes = ori_axi_burst::lane_mask(t.addr, int'(t.len), int'(t.size), t.burst, k, lay.strb_w());
      if (holes) lanes &= MaxStrbW'($urandom());
      t.wstrb.push_back(lanes);
      t.wdata.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      t.wuser.push_back(8'($urandom()) & ((8'd1 << cfg.axi_user_w) - 1));
      t.poison_beat.push_back(1'b0);
      if ((lanes & sb.strb_mask()) != sb.strb_mask()) t.partial = 1'b1;
    end
    if (!is_write) begin
      t.wstrb.delete();
      t.wdata.delete();
      t.wuser.delete();
      t.poison_beat.delete();
      t.partial = 1'b0;
    end
    return t;
  endfunction

  // A random slot: mostly OKAY pages, some with response changes, SLVERR and DECERR.
  function int unsigned rand_slot();
    int unsigned page;
    int unsigned pick;
    pick = $urandom_range(99);
    page = (pick < 70) ? $urandom_range(12) : (pick < 85) ? 13 : (pick < 93) ? 14 : 15;
    return ($urandom_range(255) << 4) | page;
  endfunction

  // Poisoned beats and truncation, on OKAY pages only (the expected B is then SLVERR).
  function void add_faults(ori_si_txn t, int unsigned poison_pct, int unsigned trunc_pct);
    if (!t.is_write || t.addr[11:8] >= 4'hC) return;
    if ($urandom_range(99) < poison_pct) begin
      t.poison_beat[$urandom_range(int'(t.len))] = 1'b1;
      if (1'($urandom_range(1))) t.poison_beat[$urandom_range(int'(t.len))] = 1'b1;
      n_poison_w++;
    end
    if ($urandom_range(99) < trunc_pct) begin
      t.trunc_at = $urandom_range(int'(t.len));
      n_trunc_w++;
    end
  endfunction

  function void push_pkt(int unsigned cls, int unsigned src, ref logic [MaxPayW-1:0] pay[$],
                         ref bit poison[$], input int cut);
    ori_si_flit_t f;
    int unsigned  n;
    n = (cut >= 0) ? cut + 1 : pay.size();
    for (int unsigned i = 0; i < n; i++) begin
      f.head    = (i == 0);
      f.tail    = (i + 1 == n);
      f.poison  = poison[i] || (cut >= 0 && i == n - 1);
      f.node    = src;
      f.payload = pay[i];
      drv.push(cls, f);
    end
  endfunction

  // Sends one transaction once its source has room; a write's W packet goes on VC1.
  // Request packet payload of t.
  function void req_payload(ori_si_txn t, ref bit [127:0] pay[$]);
    ori_ni_req_t q;
    q.is_ar = !t.is_write;
    q.tag   = t.tag;
    q.slot  = t.slot;
    q.epoch = t.epoch;
    q.len   = t.len;
    q.size  = t.size;
    q.burst = t.burst;
    q.lock  = t.lock;
    q.cache = t.cache;
    q.prot  = t.prot;
    q.qos   = t.qos;
    q.user  = t.user;
    q.addr  = t.addr;
    q.rest  = 1'b0;
    lay.req_payload(q, pay);
  endfunction

  // W packet payload of t: head {tag, slot, epoch, beats_m1, partial, user of beat 0}, strobe
  // flits when partial, beats.
  function void w_payload(ori_si_txn t, ref bit [127:0] pay[$]);
    ori_ni_whead_t                                      h;
    bit            [ori_ni_agent_pkg::MaxBeatStrbW-1:0] strb[$];
    bit            [ori_ni_agent_pkg::MaxBeatDataW-1:0] data[$];
    h.tag      = t.tag;
    h.slot     = t.slot;
    h.epoch    = t.epoch;
    h.beats_m1 = 4'(t.len);
    h.partial  = t.partial;
    h.user     = t.wuser[0];
    h.rest     = 1'b0;
    foreach (t.wstrb[k]) strb.push_back(t.wstrb[k]);
    foreach (t.wdata[k]) data.push_back(t.wdata[k]);
    lay.w_payload(h, strb, data, pay);
  endfunction

  // Sends one transaction once its source has a free slot (as its MI would); a write's W
  // packet goes on VC1.
  task send(ori_si_txn t);
    bit          [      127:0] p128       [$];
    logic        [MaxPayW-1:0] pay        [$];
    bit                        pois       [$];
    int                        cut;
    int unsigned               first_beat;
    int                        k;
    k = -1;
    while (!stop) begin
      k = sb.alloc_slot(t.src);
      if (k >= 0) break;
      @(posedge nvif.clk_i);
    end
    if (stop) return;
    t.slot   = 4'(k);
    t.epoch  = sb.slot_epoch[t.src][k];
    t.serial = serial++;
    n_txn++;
    sb.expect_txn(t);
    if (t.aw_poison) n_aw_poison++;
    req_payload(t, p128);
    foreach (p128[i]) pay.push_back(p128[i]);
    foreach (pay[i]) pois.push_back(t.aw_poison && i == 0);
    if (!t.aw_lost) push_pkt(int'(ori_pkg::MsgReq), t.src, pay, pois, -1);
    if (!t.is_write || t.w_lost) return;
    // aw_first: the W packet is presented only once every queued request flit was taken, so
    // that it cannot overtake its AW.
    while (aw_first && drv.q[ori_pkg::MsgReq].size() != 0) @(posedge nvif.clk_i);
    p128.delete();
    pay.delete();
    pois.delete();
    w_payload(t, p128);
    foreach (p128[i]) pay.push_back(p128[i]);
    first_beat = 1 + (t.partial ? lay.strb_flits(t.beats()) : 0);
    foreach (pay[i]) begin
      pois.push_back((i >= first_beat) && t.poison_beat[(i-first_beat)/lay.flits_per_beat()]);
    end
    cut = (t.trunc_at >= 0) ? int'(first_beat) + t.trunc_at * int'(lay.flits_per_beat()) : -1;
    push_pkt(int'(ori_pkg::MsgWdata), t.src, pay, pois, cut);
  endtask

  // Waits until every packet is taken and every response is in, then checks and clears.
  task quiesce(string phase, int unsigned limit = 200000);
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 40) begin
      @(posedge nvif.clk_i);
      waited++;
      if (drv.idle() && sb.all_done()) quiet++;
      else quiet = 0;
      if (waited > limit) begin
        sb.fail($sformatf(
                "%s: no quiescence after %0d cycles (VC2 %0d VC1 %0d flits queued)",
                phase,
                limit,
                drv.q[ori_pkg::MsgReq].size(),
                drv.q[ori_pkg::MsgWdata].size()
                ));
        foreach (sb.os[s]) begin
          if (sb.os[s] != 0) $display("  source %0d: %0d outstanding", s, sb.os[s]);
        end
        break;
      end
    end
    if (lite) check_lite(phase);
    else sb.check_axi4();
    $display(
        "%s: %0d transactions, cycle %0d, AXI max outstanding %0d writes %0d reads, %0d errors",
        phase, sb.all_txn.size(), nvif.cycle, sb.axi_wr_os_max, sb.axi_rd_os_max, errors());
    last_wr_os_max = sb.axi_wr_os_max;
    last_rd_os_max = sb.axi_rd_os_max;
    sb.clear();
    sb.release_lost();
    pois_os.delete();
  endtask

  function void set_backpressure(int unsigned pct);
    sink.set_ready_pct(pct);
    sub.aw_ready_pct = pct;
    sub.w_ready_pct  = pct;
    sub.ar_ready_pct = pct;
    sub.b_valid_pct  = pct;
    sub.r_valid_pct  = pct;
    drv.gap_pct      = 100 - pct;
  endfunction

  function void rand_knobs();
    sink.set_ready_pct($urandom_range(100, 30));
    sub.aw_ready_pct = $urandom_range(100, 30);
    sub.w_ready_pct  = $urandom_range(100, 30);
    sub.ar_ready_pct = $urandom_range(100, 30);
    sub.b_valid_pct  = $urandom_range(100, 30);
    sub.r_valid_pct  = $urandom_range(100, 30);
    sub.lat_min      = 0;
    sub.lat_max      = $urandom_range(30);
    drv.gap_pct      = $urandom_range(40);
  endfunction

  // Holds VC2 now and then, so that W packets arrive ahead of their AW.
  task vc2_holds();
    forever begin
      repeat ($urandom_range(300, 50)) @(posedge nvif.clk_i);
      if (vc2_toggle) begin
        drv.hold[ori_pkg::MsgReq] = 1'b1;
        repeat ($urandom_range(80, 10)) @(posedge nvif.clk_i);
        drv.hold[ori_pkg::MsgReq] = 1'b0;
      end
    end
  endtask

  task random_traffic(int unsigned count, int unsigned poison_pct, int unsigned trunc_pct);
    ori_si_txn t;
    for (int unsigned i = 0; i < count && !stop; i++) begin
      t = gen(srcs[$urandom_range(srcs.size()-1)], 1'($urandom_range(1)), rand_slot());
      add_faults(t, poison_pct, trunc_pct);
      send(t);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Modes
  // ------------------------------------------------------------------------------------------
  task run(string mode);
    fork
      drv.run();
      sink.run();
      sub.run();
      if (axi5) chk_mon.run();
      sb.run();
      vc2_holds();
    join_none
    reset(10);
    if (mode == "random") run_random();
    else if (mode == "directed") run_directed();
    else if (mode == "reset") run_reset();
    else if (mode == "lite") run_lite();
    else if (mode == "wfull") run_wfull();
    else run_mode(mode);
    $display("SI bench: %0d transactions, %0d with poisoned beats, %0d truncated, %0d poisoned AW",
             n_txn, n_poison_w, n_trunc_w, n_aw_poison);
    $display("SI bench: %0d W packets ahead of their AW, %0d R bursts split on a response change",
             drv.overtakes, sb.n_r_splits);
  endtask

  // Modes of the extending tests.
  virtual task run_mode(string mode);
    sb.fail($sformatf("unknown mode %s", mode));
  endtask

  task reset(int unsigned cycles);
    tvif.rst_n <= 1'b0;
    repeat (cycles) @(posedge nvif.clk_i);
    sb.reset_slots();
    tvif.rst_n <= 1'b1;
    @(posedge nvif.clk_i);
  endtask

  task run_random();
    int unsigned splits;
    splits     = 0;
    vc2_toggle = 1'b1;
    for (int unsigned p = 0; p < 10; p++) begin
      rand_knobs();
      random_traffic(300, 6, 4);
      quiesce($sformatf("random phase %0d", p));
      splits += sb.n_r_splits;
    end
    vc2_toggle = 1'b0;
    $display("RESULT si_w_ahead_of_aw %0d packets target >= 1", drv.overtakes);
    if (drv.overtakes == 0) sb.fail("no W packet was presented ahead of its AW");
    if (sb.n_r_splits == 0) sb.fail("no R burst was split by a response change");
    if (n_poison_w == 0 || n_trunc_w == 0) sb.fail("no poisoned or no truncated W packet sent");
  endtask

  task run_directed();
    ori_si_txn t;
    set_backpressure(100);
    // W before AW: VC2 held while the W packets of two sources are presented.
    drv.hold[ori_pkg::MsgReq] = 1'b1;
    for (int unsigned i = 0; i < 6; i++) begin
      t = gen(srcs[i%2], 1'b1, (i << 4) | 1);
      send(t);
    end
    repeat (300) @(posedge nvif.clk_i);
    if (sb.axi_aw_cnt != 0) begin
      sb.fail($sformatf("%0d AWs issued while no AW packet had arrived", sb.axi_aw_cnt));
    end
    if (drv.overtakes < 1) sb.fail("no W packet presented ahead of its AW");
    drv.hold[ori_pkg::MsgReq] = 1'b0;
    quiesce("W before AW");
    // Poisoned W beats.
    for (int unsigned i = 0; i < 24; i++) begin
      t = gen(srcs[i%srcs.size()], 1'b1, ((i + 16) << 4) | (i % 13));
      add_faults(t, 100, 0);
      send(t);
    end
    quiesce("poisoned W beats");
    // Truncated W packets (some also with poisoned beats), mixed with clean writes.
    for (int unsigned i = 0; i < 30; i++) begin
      t = gen(srcs[i%srcs.size()], 1'b1, ((i + 48) << 4) | (i % 13));
      if (i % 3 != 2) add_faults(t, 30, 100);
      send(t);
    end
    quiesce("truncated W packets");
    // Poisoned AW heads: their W packets drained, later writes of the source matched right.
    for (int unsigned i = 0; i < 24; i++) begin
      t = gen(srcs[i%3], (i % 4 != 3), ((i + 96) << 4) | (i % 13));
      if (t.is_write && (i % 4 == 1)) t.aw_poison = 1'b1;
      send(t);
    end
    quiesce("poisoned AW heads");
    // Outstanding limits: a slow subordinate and four sources with 16 each.
    sub.lat_min = 400;
    sub.lat_max = 400;
    for (int unsigned i = 0; i < 64; i++) begin
      t = gen(srcs[i%4], (i % 4) >= 2, ((i + 128) << 4) | (i % 13));
      send(t);
    end
    quiesce("16 outstanding");
    $display("RESULT si_max_outstanding_reads %0d transactions target == %0d", last_rd_os_max,
             cfg.si_outstanding);
    $display("RESULT si_max_outstanding_writes %0d transactions target == 16", last_wr_os_max);
    if (last_rd_os_max != int'(cfg.si_outstanding) || last_wr_os_max != 16) begin
      sb.fail($sformatf(
              "outstanding at the AXI port: %0d reads, %0d writes (16 each expected)",
              last_rd_os_max,
              last_wr_os_max
              ));
    end
    sub.lat_min = 0;
    sub.lat_max = 4;
    // Every burst type, size and length, reads and writes, full and partial strobes.
    for (int unsigned b = 0; b < 3; b++) begin
      for (int unsigned s = 0; s <= max_size(); s++) begin
        for (int unsigned l = 0; l < 16; l++) begin
          if (b == int'(ori_pkg::AxiBurstWrap) && !(l inside {1, 3, 7, 15})) continue;
          for (int unsigned d = 0; d < 2; d++) begin
            t = gen(
                srcs[$urandom_range(
                    srcs.size()-1
                )],
                d[0],
                ((l + 16 * s) << 4) | (l % 13),
                b,
                s,
                l,
                (l % 2)
            );
            send(t);
          end
        end
      end
    end
    quiesce("burst shapes");
    // Heavy backpressure on every channel.
    set_backpressure(25);
    sub.lat_max = 20;
    random_traffic(120, 5, 5);
    quiesce("heavy backpressure");
  endtask

  task run_reset();
    rand_knobs();
    vc2_toggle = 1'b1;
    for (int unsigned r = 0; r < 3; r++) begin
      stop = 1'b0;
      fork
        random_traffic(400, 5, 5);
        begin
          repeat ($urandom_range(1500, 600)) @(posedge nvif.clk_i);
          stop = 1'b1;
        end
      join
      // Reset in the middle of the traffic; everything in flight is dropped.
      $display("reset %0d at cycle %0d: %0d transactions sent, AXI outstanding %0d/%0d", r,
               nvif.cycle, sb.all_txn.size(), sb.axi_wr_os, sb.axi_rd_os);
      tvif.rst_n <= 1'b0;
      @(posedge nvif.clk_i);
      drv.flush();
      drv.clear_counts();
      repeat (5) @(posedge nvif.clk_i);
      sb.clear();
      sb.reset_slots();
      pois_os.delete();
      tvif.rst_n <= 1'b1;
      @(posedge nvif.clk_i);
      stop = 1'b0;
      random_traffic(200, 5, 5);
      quiesce($sformatf("after reset %0d", r));
    end
    vc2_toggle = 1'b0;
  endtask

  task run_lite();
    ori_si_txn t;
    vc2_toggle = 1'b1;
    for (int unsigned p = 0; p < 6; p++) begin
      rand_knobs();
      for (int unsigned i = 0; i < 250; i++) begin
        if (1'($urandom_range(1))) begin
          t = gen(srcs[$urandom_range(srcs.size()-1)], 1'b1, next_wslot++);
        end else if (p > 0 && clean_slots.size() > 0 && 1'($urandom_range(1))) begin
          t = gen(
              srcs[$urandom_range(
                  srcs.size()-1
              )],
              1'b0,
              clean_slots[$urandom_range(
                  clean_slots.size()-1)]
          );
        end else begin
          t = gen(srcs[$urandom_range(srcs.size()-1)], 1'b0, 2048 + rand_slot());
        end
        send(t);
      end
      quiesce($sformatf("lite phase %0d", p));
    end
    vc2_toggle = 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite checks
  // ------------------------------------------------------------------------------------------
  function bit [7:0] ref_byte(bit [63:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : sub.init_byte(a);
  endfunction

  function bit [63:0] word_addr(ori_si_txn t, int unsigned n);
    return ori_axi_burst::beat_addr(t.addr, int'(t.len), int'(t.size), t.burst,
                                    n) & ~64'(lay.strb_w() - 1);
  endfunction

  // Responses of this phase against the reference memory as it stood before the phase, then
  // the phase's writes applied to it and the subordinate's memory compared slot by slot.
  function void check_lite(string phase);
    ori_si_txn                   t;
    ori_si_rx_pkt                p;
    int unsigned                 beat;
    int unsigned                 exp_w;
    int unsigned                 exp_r;
    int unsigned                 got_w;
    int unsigned                 got_r;
    bit           [         1:0] exp_resp;
    bit           [        63:0] a;
    bit           [MaxStrbW-1:0] lanes;
    exp_w = 0;
    exp_r = 0;
    foreach (sb.rd_exp[kk]) begin
      for (int unsigned i = 0; i < sb.rd_exp[kk].size(); i++) begin
        t = sb.rd_exp[kk][i];
        exp_r += t.beats();
        beat = 0;
        while (beat < t.beats()) begin
          p = sb.pop_r(kk);
          if (p == null) begin
            sb.fail($sformatf("%s: R packets end at beat %0d", t.sprint(), beat));
            break;
          end
          for (int unsigned n = 0; n < p.beats && beat + n < t.beats(); n++) begin
            a = word_addr(t, beat + n);
            lanes = ori_axi_burst::lane_mask(t.addr, int'(t.len), int'(t.size), t.burst, beat + n,
                                             lay.strb_w());
            exp_resp = t.lock ? ori_pkg::AxiRespOkay : ori_si_resp_map::r_resp(a);
            if (p.resp != exp_resp) begin
              sb.fail(
                  $sformatf(
                  "%s beat %0d: %s, expected resp %0d", t.sprint(), beat + n, p.sprint(), exp_resp
                  ));
            end
            for (int unsigned b = 0; b < lay.strb_w(); b++) begin
              if (lanes[b] && p.data[n][8*b+:8] != ref_byte(a + 64'(b))) begin
                sb.fail($sformatf(
                        "%s beat %0d byte %0d: %0h, expected %0h",
                        t.sprint(),
                        beat + n,
                        b,
                        p.data[n][8*b+:8],
                        ref_byte(
                            a + 64'(b)
                        )
                        ));
              end
            end
          end
          beat += p.beats;
          if (beat > t.beats())
            sb.fail($sformatf("%s: %s runs past the burst", t.sprint(), p.sprint()));
          if (p.last != (beat >= t.beats())) begin
            sb.fail($sformatf("%s: %s last flag wrong", t.sprint(), p.sprint()));
          end
        end
      end
    end
    foreach (sb.r_rx[kk]) begin
      if (sb.r_rx[kk].size() != 0)
        sb.fail($sformatf("%0d R packets left for key %0h", sb.r_rx[kk].size(), kk));
    end
    foreach (sb.wr_exp[kk]) begin
      for (int unsigned i = 0; i < sb.wr_exp[kk].size(); i++) begin
        t = sb.wr_exp[kk][i];
        exp_w += t.beats();
        exp_resp = ori_pkg::AxiRespOkay;
        for (int unsigned n = 0; n < t.beats(); n++) begin
          exp_resp = ori_si_resp_map::worst(exp_resp, ori_si_resp_map::w_resp(word_addr(t, n)));
        end
        if (t.lock) exp_resp = ori_pkg::AxiRespOkay;
        else exp_resp = t.exp_bresp(exp_resp);
        if (!sb.b_rx.exists(kk) || i >= sb.b_rx[kk].size()) begin
          sb.fail($sformatf("%s: no B packet", t.sprint()));
        end else if (sb.b_rx[kk][i].resp != exp_resp) begin
          sb.fail($sformatf(
                  "%s: %s, expected resp %0d", t.sprint(), sb.b_rx[kk][i].sprint(), exp_resp));
        end
      end
      if (sb.b_rx.exists(kk) && sb.b_rx[kk].size() > sb.wr_exp[kk].size()) begin
        sb.fail(
            $sformatf(
            "%0d B packets for key %0h, %0d writes", sb.b_rx[kk].size(), kk, sb.wr_exp[kk].size()));
      end
    end
    // Single transfers at the subordinate: one per beat.
    got_w = 0;
    got_r = 0;
    foreach (sub.done_q[i]) begin
      if (sub.done_q[i].is_write) got_w++;
      else got_r++;
    end
    if (got_w != exp_w || got_r != exp_r) begin
      sb.fail($sformatf(
              "%s: %0d write and %0d read transfers, %0d and %0d beats sent",
              phase,
              got_w,
              got_r,
              exp_w,
              exp_r
              ));
    end
    // Apply the writes (exclusive writes excluded: their slot is not used again).
    foreach (sb.wr_exp[kk]) begin
      foreach (sb.wr_exp[kk][i]) begin
        t = sb.wr_exp[kk][i];
        if (t.lock) continue;
        for (int unsigned n = 0; n < t.beats(); n++) begin
          a = word_addr(t, n);
          lanes =
              ori_axi_burst::lane_mask(t.addr, int'(t.len), int'(t.size), t.burst, n, lay.strb_w());
          for (int unsigned b = 0; b < lay.strb_w(); b++) begin
            if (lanes[b] && t.exp_strb(n) [b]) ref_mem[a+64'(b)] = t.wdata[n][8*b+:8];
          end
        end
        a = t.addr & ~64'hFF;
        for (int unsigned b = 0; b < 256; b++) begin
          if (sub.read_byte(a + 64'(b)) != ref_byte(a + 64'(b))) begin
            sb.fail($sformatf(
                    "%s: memory byte %0h is %0h, expected %0h",
                    t.sprint(),
                    a + 64'(b),
                    sub.read_byte(
                        a + 64'(b)
                    ),
                    ref_byte(
                        a + 64'(b)
                    )
                    ));
            break;
          end
        end
        clean_slots.push_back(int'((t.addr >> 8) & 64'hFFFFF));
      end
    end
  endfunction

  // Event count deltas since (p0, x0) of poison_rsp and discard.
  function void expect_events(string what, int unsigned p0, int unsigned x0, int unsigned exp_p,
                              int unsigned exp_x);
    if (tvif.n_poison - p0 != exp_p || tvif.n_discard - x0 != exp_x) begin
      sb.fail($sformatf(
              "%s: %0d poison_rsp and %0d discard events, expected %0d and %0d",
              what,
              tvif.n_poison - p0,
              tvif.n_discard - x0,
              exp_p,
              exp_x
              ));
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Whole-burst W acceptance
  // ------------------------------------------------------------------------------------------
  // Longest run of cycles in which a W flit after a taken head is presented and not taken.
  task watch_vc1();
    bit          in_pkt;
    int unsigned run;
    in_pkt = 1'b0;
    run    = 0;
    forever begin
      @(posedge nvif.clk_i);
      if (!nvif.rst_ni) begin
        in_pkt = 1'b0;
        run    = 0;
        continue;
      end
      if (nvif.inj_valid[ori_pkg::MsgWdata] !== 1'b1) continue;
      if (nvif.inj_ready[ori_pkg::MsgWdata] === 1'b1) begin
        if (nvif.inj_head[ori_pkg::MsgWdata]) n_w_heads++;
        in_pkt = !nvif.inj_tail[ori_pkg::MsgWdata];
        run    = 0;
      end else if (in_pkt) begin
        run++;
        if (run > max_mid_stall) max_mid_stall = run;
      end
    end
  endtask

  task run_wfull();
    ori_si_txn   t;
    int unsigned n_rd;
    int unsigned r_done;
    set_backpressure(100);
    sub.lat_min     = 0;
    sub.lat_max     = 2;
    sub.w_ready_pct = 0;
    fork
      watch_vc1();
    join_none
    n_rd = 0;
    for (int unsigned i = 0; i < 24; i++) begin
      // 16-beat bursts and short ones, so that several heads fit before the buffer is full.
      t = gen(
          srcs[i%srcs.size()],
          1'b1,
          (i << 4) | 1,
          ori_pkg::AxiBurstIncr,
          max_size(),
          (i % 3 == 0) ? 15 : int'($urandom_range(
              3
          )),
          0
      );
      send(t);
      if (i % 2 == 1) begin
        send(gen(srcs[(i+1)%srcs.size()], 1'b0, (i << 4) | 2));
        n_rd++;
      end
    end
    repeat (3000) @(posedge nvif.clk_i);
    r_done = 0;
    foreach (sb.r_rx[kk]) foreach (sb.r_rx[kk][j]) if (sb.r_rx[kk][j].last) r_done++;
    $display(
        "WREADY low: %0d W heads taken, %0d W flits wait, stall in a packet %0d, reads %0d/%0d",
        n_w_heads, drv.q[ori_pkg::MsgWdata].size(), max_mid_stall, r_done, n_rd);
    if (max_mid_stall > 2) begin
      sb.fail($sformatf(
              "a W packet whose head was taken stalled %0d cycles with WREADY low", max_mid_stall));
    end
    if (drv.q[ori_pkg::MsgWdata].size() == 0) begin
      sb.fail("every W packet was taken with WREADY low: the bench did not fill the W buffer");
    end
    if (r_done != n_rd) begin
      sb.fail($sformatf("%0d of %0d reads completed while WREADY was low", r_done, n_rd));
    end
    sub.w_ready_pct = 100;
    quiesce("whole-burst W acceptance");
    if (max_mid_stall > 2) begin
      sb.fail($sformatf("a W packet stalled %0d cycles after its head was taken", max_mid_stall));
    end
  endtask

endclass
