// ori_mi_scoreboard: end-to-end checks of the MI between its AXI port (manager agent) and its
// flit port (SI-side emulator). Each accepted AW and AR gets a record with the outcome the
// reference model expects (ori_model_axi_expect). Checks:
//   request packets: one per network-bound request, per direction and destination in
//     acceptance order, with
//     the AXI fields, the destination node and tag rules (one tag per active (direction, ID),
//     no tag shared by two active ones); none for a local response;
//   same-ID ordering: a request reaches the network only when every earlier transaction of
//     its (direction, ID) to another network destination has been answered by the emulator
//     (the MI may count a transaction complete when its response arrives, before the manager
//     takes it; the order of responses at the AXI port is checked separately);
//   W packets: per destination in AW order, tag of their AW, beats_m1 = len,
//     partial exactly when some strobe is zero, the strobes (zero for beats missing before an
//     early WLAST) and the data of enabled bytes;
//   responses at the AXI port: B and R beats as the emulator answered (SLVERR for poisoned or
//     missing beats and for a WLAST mismatch), or the local SLVERR / DECERR with len + 1 R
//     beats; data of every beat that was not poisoned;
//   outstanding: network transactions between their request packet and the end of their
//     response packet never exceed Cfg.mi_outstanding;
//   slot and epoch: a request names a slot that no open transaction holds; its epoch is the
//     one the model (ori_model_axi_mi_*) expects: the slot's previous epoch, advanced by one
//     after a timeout or a loss (either where the previous outcome was ambiguous, a response
//     in the cycle of its timeout); its W packet carries the same slot and epoch;
//   response matching (model): every response head reaching the MI is given to the model,
//     which says whether it is dropped (late or stale) and which older slots of its tag it
//     proves lost; a lost transaction is answered SLVERR beyond the beats already delivered
//     (RLAST on beat len + 1), counted in n_model_lost (the lost_rsp events);
//   R beats: every R packet placed by its first field as the model says: SLVERR beats of zero
//     data in the positions of lost packets before it, then its own beats at their positions,
//     then SLVERR up to len + 1 (a final packet lost or truncated), never beats of another
//     read and never the subordinate's beats in a lost packet's position (a packet the model
//     drains delivers nothing, counted in n_model_drain);
//   timeout: a transaction whose response never comes, or comes poisoned (B), is answered
//     SLVERR (len + 1 R beats) no earlier than (limit - 1) tick periods after its request
//     packet and, unless it waits for an earlier same-ID transaction, within limit periods
//     and a margin.
// Plans (set by a test before the transaction is sent, by serial number): plan_delay -1 lost,
// else cycles from the request packet to the response; plan_poison_b; plan_expect 1 (timeout
// expected), 2 (timeout or the emulator's response, which the test makes OKAY), 3 (timeout
// expected, no upper bound: it waits for an earlier same-ID transaction).
class ori_mi_scoreboard;

  ori_axi_manager mgr;
  ori_ni_layout lay;
  int cfg_idx;
  bit lite;
  bit mi_axi5;  // the MI carries the AXI5 extensions (ori_model_axi5_on of its router)
  int unsigned n_rpoison;  // R beats checked with RPOISON expected
  int unsigned max_os;
  ori_mi_rec recs[int];
  ori_mi_rec req_q[int][$];  // per req_key(direction, destination): request not yet seen
  ori_mi_rec w_q[int][$];  // per destination: writes whose W packet is not yet seen
  ori_mi_rec open_q[int][$];  // per (direction, ID) key, not completed at the AXI port
  int tag_key[16];
  int unsigned tag_cnt[16];
  int unsigned in_flight;
  int unsigned max_in_flight;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_net;
  int unsigned n_decerr;
  int unsigned n_slverr;
  int unsigned n_wlast_bad;
  int unsigned n_timed_out;
  int model_h;  // the model's MI response tracker
  ori_mi_rec slot_rec[int];  // open network transaction of each slot
  int unsigned n_model_lost;
  int unsigned n_model_drop;
  int unsigned n_model_drain;  // R packets drained by their first field (discard events)
  int plan_r_pkts[int];  // R burst split into this many packets
  int plan_r_lose[int];  // bit k: R packet k is not sent
  int plan_epoch_skew[int];  // the response carries epoch + skew (a stale response)
  int plan_delay[int];
  bit plan_poison_b[int];
  int plan_expect[int];
  int unsigned t_req_of[int];  // by serial: cycle of the request packet
  int tag_of[int];  // by serial: tag of the request packet
  int slot_of[int];  // by serial: slot and epoch of the request packet
  int epoch_of[int];
  // Timeout window: tick period in cycles and limit in ticks (0: no window check)
  int unsigned to_period;
  int unsigned to_limit;
  int unsigned to_margin;

  function new(ori_axi_manager mgr, ori_ni_layout lay, int cfg_idx, bit lite, int unsigned max_os);
    this.mgr      = mgr;
    this.lay      = lay;
    this.cfg_idx  = cfg_idx;
    this.lite     = lite;
    this.max_os   = max_os;
    mi_axi5       = 1'b0;
    n_rpoison     = 0;
    errors        = 0;
    n_checked     = 0;
    n_net         = 0;
    n_decerr      = 0;
    n_slverr      = 0;
    n_wlast_bad   = 0;
    n_timed_out   = 0;
    to_period     = 0;
    to_limit      = 0;
    to_margin     = 40;
    max_in_flight = 0;
    n_model_lost  = 0;
    n_model_drop  = 0;
    n_model_drain = 0;
    model_h       = ori_model_axi_dpi_pkg::ori_model_axi_mi_new();
    clear();
  endfunction

  function void clear();
    recs.delete();
    req_q.delete();
    w_q.delete();
    open_q.delete();
    for (int t = 0; t < 16; t++) begin
      tag_key[t] = -1;
      tag_cnt[t] = 0;
    end
    in_flight = 0;
    slot_rec.delete();
    void'(ori_model_axi_dpi_pkg::ori_model_axi_mi_reset(model_h));
    plan_delay.delete();
    plan_poison_b.delete();
    plan_expect.delete();
    plan_r_pkts.delete();
    plan_r_lose.delete();
    plan_epoch_skew.delete();
  endfunction  // Request order holds per direction and destination (one path, one VC per class).
  function int req_key(bit is_write, int dest);
    return (is_write ? 0 : 64) + dest;
  endfunction

  function void fail(string msg);
    $error("scoreboard: %s", msg);
    errors++;
  endfunction

  function bit idle();
    return recs.size() == 0;
  endfunction

  // Accepted requests and completed transactions of this cycle.
  function void step();
    while (mgr.aw_acc_q.size() > 0) accept(mgr.aw_acc_q.pop_front());
    while (mgr.ar_acc_q.size() > 0) accept(mgr.ar_acc_q.pop_front());
    while (mgr.done_q.size() > 0) complete(mgr.done_q.pop_front());
  endfunction

  function void accept(ori_axi_item it);
    ori_mi_rec r;
    r = new(it);
    r.exp_code = ori_model_axi_dpi_pkg::ori_model_axi_expect(
        cfg_idx, longint'(it.addr), int'(it.len), int'(it.size), int'(it.burst), int'(lite));
    if (r.exp_code == -1) fail($sformatf("model refused %s", it.sprint()));
    recs[int'(it.serial)] = r;
    open_q[r.key()].push_back(r);
    if (r.network()) begin
      req_q[req_key(it.is_write, r.exp_code)].push_back(r);
      if (it.is_write) w_q[r.exp_code].push_back(r);
    end
  endfunction

  // A request packet from the emulator; returns its record, or null when none matches.
  function ori_mi_rec on_request(ori_ni_req_t q, int node, int unsigned cycle);
    ori_mi_rec r;
    int        d;
    d = req_key(!q.is_ar, node);
    if (!req_q.exists(d) || req_q[d].size() == 0) begin
      fail($sformatf(
           "%s request packet (tag %0d addr %0h) at node %0d with none expected",
           q.is_ar ? "AR" : "AW",
           q.tag,
           q.addr,
           node
           ));
      return null;
    end
    r = req_q[d].pop_front();
    check_req_fields(r, q, node);
    r.tag       = int'(q.tag);
    r.req_seen  = 1'b1;
    r.ambiguous = plan_expect.exists(int'(r.it.serial)) && plan_expect[int'(r.it.serial)] == 2;
    check_slot(r, int'(q.slot), int'(q.epoch));
    t_req_of[int'(r.it.serial)] = cycle;
    tag_of[int'(r.it.serial)]   = r.tag;
    check_tag(r);
    check_order(r);
    if (r.it.is_write && r.w_seen && (r.w_tag != r.tag || r.w_slot != r.slot ||
                                      r.w_epoch != r.epoch)) begin
      fail($sformatf(
           "%s: W packet tag/slot/epoch %0d/%0d/%0d, AW %0d/%0d/%0d",
           r.it.sprint(),
           r.w_tag,
           r.w_slot,
           r.w_epoch,
           r.tag,
           r.slot,
           r.epoch
           ));
    end
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    if (in_flight > max_os) begin
      fail($sformatf("%0d network transactions in flight, limit %0d", in_flight, max_os));
    end
    return r;
  endfunction

  function void check_req_fields(ori_mi_rec r, ori_ni_req_t q, int node);
    ori_axi_item it;
    bit          ok;
    it = r.it;
    ok = (node == r.exp_code) && (q.addr == (it.addr & ((64'(1) << lay.addr_w) - 1))) && !q.rest;
    if (lite) begin
      ok &= (q.len == 0) && (q.size == $clog2(lay.strb_w())) &&
          (q.burst == ori_pkg::AxiBurstIncr) && (q.prot == it.prot);
    end else begin
      ok &= (q.len == it.len) && (q.size == it.size) && (q.burst == it.burst) &&
          (q.lock == it.lock) && (q.cache == it.cache) && (q.prot == it.prot) &&
          (q.qos == it.qos) && (q.user == it.user);
    end
    if (!ok) begin
      $display("%s to node %0d: request packet node %0d addr %0h len %0d size %0d burst %0d",
               it.sprint(), r.exp_code, node, q.addr, q.len, q.size, q.burst);
      fail($sformatf(
           "request packet lock %0d cache %0h prot %0h qos %0h user %0h rest %0d",
           q.lock,
           q.cache,
           q.prot,
           q.qos,
           q.user,
           q.rest
           ));
    end
  endfunction

  // The slot is free (a slot whose transaction the MI answered locally, by its timeout, is
  // free again) and the epoch is the model's.
  function void check_slot(ori_mi_rec r, int slot, int epoch);
    ori_mi_rec o;
    int        code;
    int        exp_e;
    bit        amb;
    amb = 1'b0;
    if (slot_rec.exists(slot)) begin
      o   = slot_rec[slot];
      amb = o.ambiguous;
      if (!(o.lost || o.by_timeout || o.ambiguous || o.model_lost || o.rsp_sent)) begin
        fail($sformatf("%s: slot %0d reused while %s is open", r.it.sprint(), slot, o.it.sprint()));
      end
      // The MI answered the old one locally.
      if (ori_model_axi_dpi_pkg::ori_model_axi_mi_slot(model_h, slot, 0) == 1) begin
        void'(ori_model_axi_dpi_pkg::ori_model_axi_mi_timeout(model_h, slot, o.epoch));
      end
    end
    exp_e = ori_model_axi_dpi_pkg::ori_model_axi_mi_slot(model_h, slot, 5);
    code = ori_model_axi_dpi_pkg::ori_model_axi_mi_issue(model_h, int'(!r.it.is_write), r.tag, slot,
                                                         epoch, int'(r.it.beats()));
    if (code == ori_model_axi_dpi_pkg::MiBadEpoch) begin
      // An ambiguous outcome (response in the cycle of the timeout) may or may not advance it.
      if (!(amb && (epoch == exp_e || epoch == ((exp_e + 15) % 16) ||
                    epoch == ((exp_e + 1) % 16)))) begin
        fail($sformatf(
             "%s: slot %0d epoch %0d, model expects %0d", r.it.sprint(), slot, epoch, exp_e));
      end
    end else if (code != 0) begin
      fail($sformatf("%s: slot %0d refused by the model (%0d)", r.it.sprint(), slot, code));
    end
    r.slot                      = slot;
    r.epoch                     = epoch;
    slot_rec[slot]              = r;
    slot_of[int'(r.it.serial)]  = slot;
    epoch_of[int'(r.it.serial)] = epoch;
  endfunction

  // The next R packet of r reached the MI: its beats become expected (after pad SLVERR beats
  // of zero data, the positions of lost packets), or are dropped with it.
  function void take_seg(ori_mi_rec r, bit keep, int pad);
    int unsigned n;
    n = r.seg_beats.pop_front();
    if (keep) begin
      for (int k = 0; k < pad; k++) begin
        r.it.exp_resp.push_back(ori_pkg::AxiRespSlverr);
        r.it.exp_rdata.push_back('0);
        r.data_chk.push_back(1'b1);
        r.exp_rpoison.push_back(1'b0);
      end
    end
    for (int unsigned k = 0; k < n; k++) begin
      if (keep) begin
        r.it.exp_resp.push_back(r.seg_resp[0]);
        r.it.exp_rdata.push_back(r.seg_data[0]);
        r.data_chk.push_back(r.seg_chk[0]);
        r.exp_rpoison.push_back(r.seg_rpoison[0]);
      end
      void'(r.seg_resp.pop_front());
      void'(r.seg_data.pop_front());
      void'(r.seg_chk.pop_front());
      void'(r.seg_rpoison.pop_front());
    end
  endfunction

  // A response head reached the MI (handshake at the emulator in unit mode; at the SI flit
  // port in the network, which keeps the order per tag).
  function void on_response_head(ori_mi_rec r, bit [127:0] payload, int unsigned cycle);
    ori_ni_rsp_t f;
    int          n;
    int          s;
    lay.unpack_rsp(ori_ni_layout::bits_t'(payload), f);
    n = ori_model_axi_dpi_pkg::ori_model_axi_mi_response(
        model_h,
        int'(f.is_r),
        int'(f.tag),
        int'(f.slot),
        int'(f.epoch),
        f.is_r ? int'(f.beats_m1) + 1 : 0,
        int'(f.last),
        f.is_r ? int'(f.first) : 0
    );
    if (n == ori_model_axi_dpi_pkg::MiDrop) begin
      n_model_drop++;
      r.rsp_dropped = 1'b1;
      if (f.is_r && r.seg_beats.size() > 0) take_seg(r, 1'b0, 0);
      return;
    end
    if (f.is_r && r.seg_beats.size() > 0) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_mi_slot(model_h, int'(f.slot), 7) == 1) begin
        n_model_drain++;  // drained by its first field: its beats are not delivered
        take_seg(r, 1'b0, 0);
      end else begin
        take_seg(r, 1'b1, ori_model_axi_dpi_pkg::ori_model_axi_mi_slot(model_h, int'(f.slot), 6));
      end
    end
    for (int k = 0; k < n; k++) begin
      s = ori_model_axi_dpi_pkg::ori_model_axi_mi_lost(model_h, k);
      if (!slot_rec.exists(s)) begin
        fail($sformatf("model declared slot %0d lost, the bench has no transaction there", s));
        continue;
      end
      slot_rec[s].model_lost = 1'b1;
      n_model_lost++;
    end
  endfunction

  // One tag per active (direction, ID), and a tag names one of them at a time.
  function void check_tag(ori_mi_rec r);
    int t;
    t = r.tag;
    if (tag_cnt[t] > 0 && tag_key[t] != r.key()) begin
      fail($sformatf("%s got tag %0d, active for key %0h", r.it.sprint(), t, tag_key[t]));
    end
    for (int u = 0; u < 16; u++) begin
      if (u != t && tag_cnt[u] > 0 && tag_key[u] == r.key()) begin
        fail($sformatf(
             "%s got tag %0d while its (direction, ID) is active on tag %0d", r.it.sprint(), t, u));
      end
    end
    tag_key[t] = r.key();
    tag_cnt[t]++;
  endfunction

  // Earlier same-(direction, ID) transactions to another network destination must have been
  // answered.
  function void check_order(ori_mi_rec r);
    int        k;
    ori_mi_rec o;
    k = r.key();
    for (int i = 0; i < open_q[k].size(); i++) begin
      o = open_q[k][i];
      if (o.it.serial >= r.it.serial) break;
      if (o.network() && o.exp_code != r.exp_code && !o.rsp_sent) begin
        fail($sformatf(
             "%s (to %0d) entered the network before %s (to %0d) completed",
             r.it.sprint(),
             r.exp_code,
             o.it.sprint(),
             o.exp_code
             ));
      end
    end
  endfunction

  // A W packet: beats and strobes as sent by the manager (checked against the oldest
  // network-bound write whose W packet is still due).
  function ori_mi_rec on_w(int node, ori_ni_whead_t h, bit [MaxStrbW-1:0] strb[$],
                           bit [MaxDataW-1:0] data[$]);
    ori_mi_rec                  r;
    ori_axi_item                it;
    bit          [MaxStrbW-1:0] exp_strb;
    bit          [MaxStrbW-1:0] full;
    bit                         exp_partial;
    int unsigned                beats_m1;
    bit                         partial;
    bit          [         7:0] user;
    beats_m1 = int'(h.beats_m1);
    partial  = h.partial;
    user     = h.user;
    if (!w_q.exists(node) || w_q[node].size() == 0) begin
      fail($sformatf("W packet (tag %0d) at node %0d with no write due", h.tag, node));
      return null;
    end
    r    = w_q[node].pop_front();
    it   = r.it;
    full = (MaxStrbW'(1) << lay.strb_w()) - 1;
    if (beats_m1 != int'(it.len)) begin
      fail($sformatf("%s: W packet beats_m1 %0d", it.sprint(), beats_m1));
      return r;
    end
    if (user != (it.wuser[0] & ((8'(1) << lay.user_w) - 1))) begin
      fail($sformatf("%s: W packet user %0h, WUSER %0h", it.sprint(), user, it.wuser[0]));
    end
    exp_partial = 1'b0;
    for (int unsigned k = 0; k <= int'(it.len); k++) begin
      exp_strb = (k < it.w_beats && k < it.wstrb.size()) ? it.wstrb[k] & full : '0;
      if (exp_strb != full) exp_partial = 1'b1;
      if (strb[k] != exp_strb) begin
        fail($sformatf("%s beat %0d: strobe %0h, expected %0h", it.sprint(), k, strb[k], exp_strb));
      end
      for (int unsigned b = 0; b < lay.strb_w(); b++) begin
        if (exp_strb[b] && data[k][8*b+:8] != it.wdata[k][8*b+:8]) begin
          fail($sformatf(
               "%s beat %0d byte %0d: data %0h, expected %0h",
               it.sprint(),
               k,
               b,
               data[k][8*b+:8],
               it.wdata[k][8*b+:8]
               ));
        end
      end
    end
    if (partial != exp_partial) begin
      fail($sformatf("%s: partial %0d, expected %0d", it.sprint(), partial, exp_partial));
    end
    r.w_seen  = 1'b1;
    r.w_tag   = int'(h.tag);
    r.w_slot  = int'(h.slot);
    r.w_epoch = int'(h.epoch);
    if (r.req_seen && (r.tag != r.w_tag || r.slot != r.w_slot || r.epoch != r.w_epoch)) begin
      fail($sformatf(
           "%s: W packet tag/slot/epoch %0d/%0d/%0d, AW %0d/%0d/%0d",
           it.sprint(),
           r.w_tag,
           r.w_slot,
           r.w_epoch,
           r.tag,
           r.slot,
           r.epoch
           ));
    end
    return r;
  endfunction

  // The emulator has sent the last flit of the response of r.
  function void on_response_sent(ori_mi_rec r);
    r.rsp_sent = 1'b1;
    release_rec(r);
  endfunction

  // Releases the tag count and the in-flight count of r once (response sent or timed out).
  function void release_rec(ori_mi_rec r);
    if (r.released || !r.req_seen) return;
    r.released = 1'b1;
    if (tag_cnt[r.tag] > 0) tag_cnt[r.tag]--;
    in_flight--;
    // A transaction with an R packet not sent keeps its slot record: the model may still
    // declare it lost, or the MI answer it by its timeout.
    if (r.slot >= 0 && slot_rec.exists(
            r.slot
        ) && slot_rec[r.slot] == r && !r.ambiguous && !r.by_timeout && !r.model_lost &&
            r.r_pkts_lost == 0 && !r.rsp_dropped) begin
      slot_rec.delete(r.slot);
    end
  endfunction

  // The timeout's answer: SLVERR (every beat of a read, len + 1 beats).
  function bit is_timeout_answer(ori_axi_item it);
    if (it.is_write) return it.resp.size() == 1 && it.resp[0] == ori_pkg::AxiRespSlverr;
    if (it.resp.size() != it.beats()) return 1'b0;
    foreach (it.resp[k]) if (it.resp[k] != ori_pkg::AxiRespSlverr) return 1'b0;
    return 1'b1;
  endfunction

  function void check_timeout(ori_mi_rec r, bit bound_hi);
    ori_axi_item it;
    int          lo;
    int          hi;
    int          dt;
    it = r.it;
    n_timed_out++;
    r.timed_out = 1'b1;
    // Tell the model, unless the slot has been taken again already.
    if (r.slot >= 0 && slot_rec.exists(r.slot) && slot_rec[r.slot] == r) begin
      void'(ori_model_axi_dpi_pkg::ori_model_axi_mi_timeout(model_h, r.slot, r.epoch));
    end
    if (!r.req_seen) begin
      fail($sformatf("%s: answered by timeout without a request packet", it.sprint()));
      return;
    end
    if (!is_timeout_answer(it)) begin
      fail($sformatf(
           "%s: timeout answer not SLVERR on every one of %0d beats (%0d beats)",
           it.sprint(),
           it.beats(),
           it.resp.size()
           ));
    end
    if (to_limit == 0) return;
    lo = int'((to_limit - 1) * to_period) - 4;
    hi = int'(to_limit * to_period + to_margin);
    dt = int'(it.t_first) - int'(r.t_req);
    if (dt < lo || (bound_hi && dt > hi)) begin
      fail($sformatf(
           "%s: timeout answer %0d cycles after the request packet, window %0d..%0d",
           it.sprint(),
           dt,
           lo,
           hi
           ));
    end
  endfunction

  // A transaction completed at the AXI port.
  function void complete(ori_axi_item it);
    ori_mi_rec                r;
    bit        [         1:0] code;
    bit        [MaxDataW-1:0] data_mask;
    int                       pe;
    data_mask = (MaxDataW'(1) << lay.data_w) - 1;
    if (!recs.exists(int'(it.serial))) begin
      fail($sformatf("%s completed without a record", it.sprint()));
      return;
    end
    r = recs[int'(it.serial)];
    recs.delete(int'(it.serial));
    if (open_q[r.key()].size() == 0 || open_q[r.key()][0] != r) begin
      fail($sformatf("%s completed out of order for its ID", it.sprint()));
    end else begin
      void'(open_q[r.key()].pop_front());
    end
    n_checked++;
    if (r.wlast_bad) n_wlast_bad++;
    if (!r.network()) begin
      code = (r.exp_code == ori_model_axi_dpi_pkg::ExpectDecerr) ? ori_pkg::AxiRespDecerr :
          ori_pkg::AxiRespSlverr;
      if (code == ori_pkg::AxiRespDecerr) n_decerr++;
      else n_slverr++;
      if (it.is_write) begin
        if (it.resp[0] != code) begin
          fail($sformatf("%s: BRESP %0d, expected local %0d", it.sprint(), it.resp[0], code));
        end
      end else begin
        if (it.resp.size() != it.beats()) begin
          fail($sformatf("%s: %0d R beats, expected %0d", it.sprint(), it.resp.size(), it.beats()));
        end
        foreach (it.resp[k]) begin
          if (it.resp[k] != code) begin
            fail($sformatf(
                 "%s beat %0d: RRESP %0d, expected local %0d", it.sprint(), k, it.resp[k], code));
          end
          if (it.rpoison_at(k)) begin
            fail($sformatf("%s beat %0d: RPOISON on a local answer", it.sprint(), k));
          end
        end
      end
      return;
    end
    n_net++;
    pe = plan_expect.exists(int'(it.serial)) ? plan_expect[int'(it.serial)] : 0;
    if (r.model_lost) begin
      // A younger response of its tag came first: SLVERR beyond what was delivered.
      check_padded(r, "lost");
      release_rec(r);
      return;
    end
    if (pe == 4) begin
      // Lost for good or partly: answered by the lost-response rule or by the timeout.
      check_padded(r, "timeout or lost");
      if (is_timeout_answer(it) || !r.rsp_sent) n_timed_out++;
      release_rec(r);
      return;
    end
    if (r.by_timeout || pe == 1 || pe == 3 || (pe == 2 && is_timeout_answer(it))) begin
      check_timeout(r, pe != 3);
      release_rec(r);
      return;
    end
    if (!r.rsp_sent) begin
      fail($sformatf("%s completed before the emulator answered it", it.sprint()));
      return;
    end
    if (it.is_write) begin
      if (it.resp[0] != it.exp_resp[0]) begin
        fail($sformatf("%s: BRESP %0d, expected %0d", it.sprint(), it.resp[0], it.exp_resp[0]));
      end
    end else begin
      check_padded(r, "response");
    end
  endfunction

  // R: the beats the emulator sent, in order, then SLVERR up to len + 1; B: the expected
  // response, SLVERR when nothing was delivered.
  function void check_padded(ori_mi_rec r, string what);
    ori_axi_item                it;
    bit          [MaxDataW-1:0] data_mask;
    bit          [         1:0] e;
    it        = r.it;
    data_mask = (MaxDataW'(1) << lay.data_w) - 1;
    if (it.is_write) begin
      e = (r.model_lost || !r.rsp_sent || r.rsp_dropped || it.exp_resp.size() == 0) ?
          ori_pkg::AxiRespSlverr : it.exp_resp[0];
      if (it.resp[0] != e) begin
        fail($sformatf("%s (%s): BRESP %0d, expected %0d", it.sprint(), what, it.resp[0], e));
      end
      return;
    end
    if (it.resp.size() != it.beats()) begin
      fail($sformatf(
           "%s (%s): %0d R beats, expected %0d", it.sprint(), what, it.resp.size(), it.beats()));
      return;
    end
    foreach (it.resp[k]) begin
      if (k < it.exp_resp.size()) begin
        if (it.resp[k] != it.exp_resp[k]) begin
          fail($sformatf(
               "%s (%s) beat %0d: RRESP %0d, expected %0d",
               it.sprint(),
               what,
               k,
               it.resp[k],
               it.exp_resp[k]
               ));
        end
        if (r.data_chk[k] && ((it.rdata[k] ^ it.exp_rdata[k]) & data_mask) != '0) begin
          fail($sformatf(
               "%s (%s) beat %0d: RDATA %0h, expected %0h",
               it.sprint(),
               what,
               k,
               it.rdata[k],
               it.exp_rdata[k]
               ));
        end
        if ((k < r.exp_rpoison.size()) && r.exp_rpoison[k]) n_rpoison++;
        if (it.rpoison_at(k) != ((k < r.exp_rpoison.size()) && r.exp_rpoison[k])) begin
          fail($sformatf(
               "%s (%s) beat %0d: RPOISON %0d, expected %0d",
               it.sprint(),
               what,
               k,
               it.rpoison_at(
                   k
               ),
               (k < r.exp_rpoison.size()) && r.exp_rpoison[k]
               ));
        end
      end else if (it.rpoison_at(k)) begin
        fail($sformatf("%s (%s) beat %0d: RPOISON on a beat not delivered", it.sprint(), what, k));
      end else if (it.resp[k] != ori_pkg::AxiRespSlverr) begin
        fail($sformatf(
             "%s (%s) beat %0d: RRESP %0d, expected SLVERR (not delivered)",
             it.sprint(),
             what,
             k,
             it.resp[k]
             ));
      end
    end
  endfunction

endclass
