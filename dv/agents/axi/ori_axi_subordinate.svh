// ori_axi_subordinate: memory-backed AXI4 subordinate agent on an ori_axi_if. Accepts AW, W
// and AR with random ready (or always ready), writes each burst into a byte memory with the
// AXI4 address sequence of its type (FIXED, INCR, WRAP), its narrow lanes and strobes, and
// answers after a latency of lat_min..lat_max cycles (0..0: zero-wait, next cycle). Responses
// of different IDs may return out of order (random choice among IDs whose response is due;
// R beats of different IDs interleave when r_interleave is set); responses of one ID return in
// order. W beats may arrive before their AW; they are attributed to AWs in order. A W burst
// whose WLAST is not on beat len + 1 is counted in wlast_errors. Bytes never written read as
// init_byte(addr). Responses come from write_resp() and read_resp(), OKAY unless overridden.
// A transaction whose start address is in mute is taken (a write's data is stored) and never
// answered, as a failing subordinate would do (counted in n_muted).
// AXI5, on every interface (one without the extensions ignores the fields): RDATACHK is
// driven as correct odd parity of every lane, RPOISON low, except for a read whose start
// address is in r_poison_map (RPOISON on the beats of its beat mask) or in r_chk_beat (the
// RDATACHK bits of r_chk_lanes flipped on beat r_chk_beat); each entry is used by one read,
// which takes it (it is removed at the AR). With axi5 (set by the environment for an
// interface with the extensions) WPOISON of every W beat is recorded in the item (wpoison).
// The check of the WDATACHK and AxADDRCHK that the fabric drives is the monitor's.
// One step per rising clock edge, as in ori_axi_manager.
class ori_axi_subordinate;

  string name;
  virtual ori_axi_if vif;
  int unsigned addr_w;
  int unsigned data_w;
  int unsigned id_w;
  int unsigned user_w;
  // Knobs
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned ar_ready_pct;
  int unsigned b_valid_pct;
  int unsigned r_valid_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  bit r_interleave;
  bit mute[bit [63:0]];
  // AXI5
  bit axi5;
  bit [15:0] r_poison_map[bit [63:0]];
  int unsigned r_chk_beat[bit [63:0]];
  bit [MaxStrbW-1:0] r_chk_lanes[bit [63:0]];
  // Memory
  bit [7:0] mem[bit [63:0]];
  // State
  ori_axi_item aw_q[$];  // accepted AWs waiting for their beats
  ori_axi_item wbeat_q[$];  // one item per accepted W beat (data, strb, last)
  ori_axi_item b_q[int][$];  // due write responses per ID key
  ori_axi_item r_q[int][$];  // read bursts per ID key, data read at AR
  ori_axi_item cur_b;
  ori_axi_item cur_r;
  ori_axi_item done_q[$];
  int unsigned wlast_errors;
  int unsigned n_writes;
  int unsigned n_reads;
  int unsigned n_muted;

  function new(string name, virtual ori_axi_if vif, int unsigned addr_w, int unsigned data_w,
               int unsigned id_w, int unsigned user_w);
    this.name    = name;
    this.vif     = vif;
    this.addr_w  = addr_w;
    this.data_w  = data_w;
    this.id_w    = id_w;
    this.user_w  = user_w;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    ar_ready_pct = 100;
    b_valid_pct  = 100;
    r_valid_pct  = 100;
    lat_min      = 0;
    lat_max      = 0;
    r_interleave = 1'b0;
    axi5         = 1'b0;
    clear();
  endfunction

  function void clear();
    aw_q.delete();
    wbeat_q.delete();
    b_q.delete();
    r_q.delete();
    cur_b = null;
    cur_r = null;
  endfunction

  // Zero exactly when everything taken has been answered: the sum of the AWs waiting for beats,
  // the W beats not yet written with their AW, the write responses due or on the B channel and
  // the read bursts not ended by their last beat (the one on the R channel included). b_q and
  // r_q keep a key once used, so their size() counts IDs seen, not responses. Muted
  // transactions are never answered and are not counted.
  function int unsigned open_transfers();
    int unsigned n;
    n = aw_q.size() + wbeat_q.size() + ((cur_b != null) ? 1 : 0);
    foreach (b_q[k]) n += b_q[k].size();
    foreach (r_q[k]) n += r_q[k].size();
    return n;
  endfunction

  function int unsigned strb_w();
    return data_w / 8;
  endfunction

  virtual function bit [7:0] init_byte(bit [63:0] addr);
    return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'h5A;
  endfunction

  function bit [7:0] read_byte(bit [63:0] addr);
    return mem.exists(addr) ? mem[addr] : init_byte(addr);
  endfunction

  // Responses; override for error injection.
  virtual function bit [1:0] write_resp(ori_axi_item it);
    return ori_pkg::AxiRespOkay;
  endfunction

  virtual function bit [1:0] read_resp(ori_axi_item it, int unsigned beat);
    return ori_pkg::AxiRespOkay;
  endfunction

  // Ordering key of a request: its ID (AXI4). The AXI4-Lite variant uses one key.
  virtual function int id_key(ori_axi_item it);
    return int'(it.id);
  endfunction

  // Beats and size as served (the AXI4-Lite variant serves one full-width beat).
  virtual function int unsigned served_len(ori_axi_item it);
    return int'(it.len);
  endfunction

  virtual function int unsigned served_size(ori_axi_item it);
    return int'(it.size);
  endfunction

  // Every poison bit of the configuration's data width (one per 64 data bits, at least one).
  function bit [MaxPoisonW-1:0] poison_ones();
    return (MaxPoisonW'(1) << ori_model_axi5_poison_w(int'(data_w))) - 1;
  endfunction

  function bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  function int unsigned latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk_i);
      clock_edge();
    end
  endtask

  // The work of one rising clock edge: cleared and idle while in reset, else one step. run()
  // calls it at every edge; a bench may call it from a process of its own at the same edges
  // instead (after drive_idle() once), as for ori_axi_manager::clock_edge.
  function void clock_edge();
    if (!vif.rst_ni) begin
      clear();
      drive_idle();
    end else begin
      step();
    end
  endfunction

  function void drive_idle();
    vif.aw_ready <= 1'b0;
    vif.w_ready  <= 1'b0;
    vif.ar_ready <= 1'b0;
    vif.b_valid  <= 1'b0;
    vif.r_valid  <= 1'b0;
    vif.r_poison <= '0;
  endfunction

  function ori_axi_item take_ax(bit is_write);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.t_addr   = vif.cycle;
    if (is_write) begin
      it.id     = vif.aw_id;
      it.addr   = vif.aw_addr;
      it.len    = vif.aw_len;
      it.size   = vif.aw_size;
      it.burst  = vif.aw_burst;
      it.lock   = vif.aw_lock;
      it.cache  = vif.aw_cache;
      it.prot   = vif.aw_prot;
      it.qos    = vif.aw_qos;
      it.region = vif.aw_region;
      it.user   = vif.aw_user;
    end else begin
      it.id     = vif.ar_id;
      it.addr   = vif.ar_addr;
      it.len    = vif.ar_len;
      it.size   = vif.ar_size;
      it.burst  = vif.ar_burst;
      it.lock   = vif.ar_lock;
      it.cache  = vif.ar_cache;
      it.prot   = vif.ar_prot;
      it.qos    = vif.ar_qos;
      it.region = vif.ar_region;
      it.user   = vif.ar_user;
    end
    return it;
  endfunction

  function void step();
    ori_axi_item it;
    // Handshakes of the ending cycle
    if (vif.aw_valid && vif.aw_ready) aw_q.push_back(take_ax(1'b1));
    if (vif.w_valid && vif.w_ready) begin
      it = new();
      it.wdata.push_back(vif.w_data);
      it.wstrb.push_back(vif.w_strb);
      it.wuser.push_back(vif.w_user);
      it.rlast.push_back(vif.w_last);
      it.wpoison.push_back(axi5 ? vif.w_poison : '0);
      wbeat_q.push_back(it);
    end
    if (vif.ar_valid && vif.ar_ready) accept_read(take_ax(1'b0));
    if (cur_b != null && vif.b_valid && vif.b_ready) begin
      cur_b.t_done = vif.cycle;
      cur_b.done   = 1'b1;
      done_q.push_back(cur_b);
      cur_b = null;
    end
    if (cur_r != null && vif.r_valid && vif.r_ready) begin
      cur_r.r_sent++;
      if (cur_r.r_sent == served_len(cur_r) + 1) begin
        void'(r_q[id_key(cur_r)].pop_front());
        cur_r.t_done = vif.cycle;
        cur_r.done   = 1'b1;
        done_q.push_back(cur_r);
        cur_r = null;
      end else if (r_interleave) begin
        cur_r = null;
      end
    end
    complete_writes();
    // Next cycle
    vif.aw_ready <= chance(aw_ready_pct);
    vif.w_ready  <= chance(w_ready_pct);
    vif.ar_ready <= chance(ar_ready_pct);
    drive_b();
    drive_r();
  endfunction

  // Writes every AW whose beats (up to WLAST, or len + 1 beats) have arrived.
  function void complete_writes();
    ori_axi_item                aw;
    int unsigned                n;
    int unsigned                beats;
    bit          [        63:0] a;
    bit          [MaxStrbW-1:0] lanes;
    bit                         found;
    while (aw_q.size() > 0) begin
      aw    = aw_q[0];
      beats = served_len(aw) + 1;
      found = 1'b0;
      for (n = 0; n < wbeat_q.size(); n++) begin
        if (wbeat_q[n].rlast[0] || n + 1 == beats) begin
          found = 1'b1;
          break;
        end
      end
      if (!found) return;
      if (!wbeat_q[n].rlast[0] || n + 1 != beats) begin
        $error("%s: WLAST on beat %0d of a %0d-beat burst %s", name, n + 1, beats, aw.sprint());
        wlast_errors++;
      end
      void'(aw_q.pop_front());
      for (int unsigned k = 0; k <= n; k++) begin
        aw.wdata.push_back(wbeat_q[0].wdata[0]);
        aw.wstrb.push_back(wbeat_q[0].wstrb[0]);
        aw.wuser.push_back(wbeat_q[0].wuser[0]);
        aw.wpoison.push_back(wbeat_q[0].wpoison[0]);
        void'(wbeat_q.pop_front());
      end
      aw.w_beats = n + 1;
      for (int unsigned k = 0; k < aw.w_beats && k < beats; k++) begin
        a = ori_axi_burst::beat_addr(aw.addr, served_len(aw), served_size(aw), aw.burst, k);
        lanes = ori_axi_burst::lane_mask(aw.addr, served_len(aw), served_size(aw), aw.burst, k,
                                         strb_w());
        a = a & ~64'(strb_w() - 1);
        for (int unsigned b = 0; b < strb_w(); b++) begin
          if (lanes[b] && aw.wstrb[k][b]) mem[a+64'(b)] = aw.wdata[k][8*b+:8];
        end
      end
      aw.resp.push_back(write_resp(aw));
      aw.w_done = 1'b1;
      aw.t_due  = vif.cycle + latency();
      n_writes++;
      if (mute.exists(aw.addr)) begin
        n_muted++;
        continue;
      end
      b_q[id_key(aw)].push_back(aw);
    end
  endfunction

  function void accept_read(ori_axi_item it);
    bit [        63:0] a;
    bit [MaxDataW-1:0] d;
    for (int unsigned k = 0; k <= served_len(it); k++) begin
      a = ori_axi_burst::beat_addr(it.addr, served_len(it), served_size(it), it.burst, k);
      a = a & ~64'(strb_w() - 1);
      d = '0;
      for (int unsigned b = 0; b < strb_w(); b++) d[8*b+:8] = read_byte(a + 64'(b));
      it.rdata.push_back(d);
      it.resp.push_back(read_resp(it, k));
      it.rpoison.push_back((r_poison_map.exists(it.addr
                           ) && r_poison_map[it.addr][k]) ? poison_ones() : '0);
      it.rchk_flip.push_back((r_chk_beat.exists(it.addr
                             ) && r_chk_beat[it.addr] == k) ? r_chk_lanes[it.addr] : '0);
    end
    if (r_poison_map.exists(it.addr)) r_poison_map.delete(it.addr);
    if (r_chk_beat.exists(it.addr)) begin
      r_chk_beat.delete(it.addr);
      r_chk_lanes.delete(it.addr);
    end
    it.t_due = vif.cycle + latency();
    n_reads++;
    if (mute.exists(it.addr)) begin
      n_muted++;
      return;
    end
    r_q[id_key(it)].push_back(it);
  endfunction

  // Picks a random key whose oldest entry is due.
  function ori_axi_item pick(ref ori_axi_item q[int][$]);
    ori_axi_item cand[$];
    foreach (q[k]) begin
      if (q[k].size() > 0 && q[k][0].t_due <= vif.cycle) cand.push_back(q[k][0]);
    end
    if (cand.size() == 0) return null;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function void drive_b();
    if (cur_b == null && chance(b_valid_pct)) begin
      cur_b = pick(b_q);
      if (cur_b != null) void'(b_q[id_key(cur_b)].pop_front());
    end
    vif.b_valid <= (cur_b != null);
    if (cur_b == null) return;
    vif.b_id   <= cur_b.id;
    vif.b_resp <= cur_b.resp[0];
    vif.b_user <= '0;
  endfunction

  function void drive_r();
    int unsigned n;
    if (cur_r == null && chance(r_valid_pct)) begin
      cur_r = pick(r_q);
    end
    vif.r_valid <= (cur_r != null);
    if (cur_r == null) return;
    n = cur_r.r_sent;
    vif.r_id      <= cur_r.id;
    vif.r_data    <= cur_r.rdata[n];
    vif.r_resp    <= cur_r.resp[n];
    vif.r_last    <= (n == served_len(cur_r));
    vif.r_user    <= '0;
    vif.r_poison  <= cur_r.rpoison[n];
    vif.r_datachk <= ori_axi5::data_chk(cur_r.rdata[n], strb_w()) ^ cur_r.rchk_flip[n];
  endfunction

endclass
