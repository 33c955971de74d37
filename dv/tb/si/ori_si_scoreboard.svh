// ori_si_scoreboard: expectations and checks of the SI bench. The test registers every
// transaction it sends (expect_txn); the scoreboard decodes the B and R packets the SI sends
// (from the ori_ni_sink) with the bench's own layouts, counts outstanding transactions per
// source (a manager interface never has more than Cfg.mi_outstanding) and at the AXI port, and
// at quiescence matches, per outgoing ID {source, tag}, the transactions sent against the
// subordinate's completed transactions (fields, beats, strobes, ID) and the response packets
// (destination = source, tag, the request's slot and epoch, response, R data, packet split on
// a response change, last flag). It also keeps the sources' outstanding-table slots as their
// MIs would: a transaction takes the lowest free slot of its source with the slot's epoch; its
// response frees it; a slot freed without a response (its transaction lost, answered by the
// MI's timeout) advances its epoch. A transaction answered by the SI itself (si_answer: fenced
// or quiesced) must never reach the subordinate and gets SLVERR: a B, or len + 1 R beats of
// zero data.
// The AXI4-Lite check (check_lite) is memory based: a reference memory built from the
// specification's address sequences against the subordinate's memory, and the expected
// responses of ori_si_resp_map.
class ori_si_scoreboard;

  ori_pkg::cfg_t            cfg;
  ori_ni_layout             lay;
  virtual ori_ni_if         nvif;
  virtual ori_axi_if        avif;
  ori_ni_sink               sink;
  ori_axi_subordinate       sub;
  bit                       lite;
  int unsigned              node_w;
  // Expected, per key src * 16 + tag
  ori_si_txn                wr_exp[int]        [ $];
  ori_si_txn                rd_exp[int]        [ $];
  ori_si_txn                all_txn        [$];
  // Received response packets, per key
  ori_si_rx_pkt             b_rx[int]          [ $];
  ori_si_rx_pkt             r_rx[int]          [ $];
  // Outstanding per source (sent, response not complete)
  int                       os[int];
  // AXI port outstanding and counters
  int                       axi_wr_os;
  int                       axi_rd_os;
  int                       axi_wr_os_max;
  int                       axi_rd_os_max;
  int unsigned              axi_aw_cnt;
  int unsigned              axi_ar_cnt;
  int unsigned              n_b;
  int unsigned              n_r_pkts;
  int unsigned              n_r_splits;
  int unsigned              errors;
  int unsigned              max_errors;

  // MI slots per source: busy and epoch
  bit                       slot_busy[int]     [16];
  bit                 [3:0] slot_epoch[int]    [16];

  function new(ori_pkg::cfg_t noc_cfg, ori_ni_layout layout, virtual ori_ni_if ni_vif,
               virtual ori_axi_if axi_vif, ori_ni_sink ni_sink, ori_axi_subordinate axi_sub,
               bit is_lite);
    cfg        = noc_cfg;
    lay        = layout;
    nvif       = ni_vif;
    avif       = axi_vif;
    sink       = ni_sink;
    sub        = axi_sub;
    lite       = is_lite;
    node_w     = ori_pkg::node_w(noc_cfg);
    errors     = 0;
    max_errors = 20;
    n_r_splits = 0;
    clear();
  endfunction

  // Drops every expectation and record (after a reset).
  function void clear();
    wr_exp.delete();
    rd_exp.delete();
    all_txn.delete();
    b_rx.delete();
    r_rx.delete();
    os.delete();
    axi_wr_os     = 0;
    axi_rd_os     = 0;
    axi_wr_os_max = 0;
    axi_rd_os_max = 0;
    axi_aw_cnt    = 0;
    axi_ar_cnt    = 0;
    n_b           = 0;
    n_r_pkts      = 0;
    sink.pkt_q.delete();
    sub.done_q.delete();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_errors) $error("cycle %0d: %s", nvif.cycle, msg);
  endfunction

  // Lowest free slot of src (-1: none), taken.
  function int alloc_slot(int unsigned src);
    for (int k = 0; k < int'(cfg.mi_outstanding); k++) begin
      if (!slot_busy[src][k]) begin
        slot_busy[src][k] = 1'b1;
        return k;
      end
    end
    return -1;
  endfunction

  // Frees a slot; advance: its transaction was lost (the MI's timeout answered it).
  function void free_slot(int unsigned src, int unsigned k, bit advance);
    slot_busy[src][k] = 1'b0;
    if (advance) slot_epoch[src][k] = slot_epoch[src][k] + 4'd1;
  endfunction

  // After a reset of the MIs: every slot free, epochs 0.
  function void reset_slots();
    slot_busy.delete();
    slot_epoch.delete();
  endfunction

  // Every slot still held without a response: lost, answered by the MI's timeout.
  function void release_lost();
    foreach (slot_busy[src]) begin
      for (int k = 0; k < 16; k++) if (slot_busy[src][k]) free_slot(src, k, 1'b1);
    end
  endfunction

  static function int key(int unsigned src, bit [3:0] tag);
    return int'(src) * 16 + int'(tag);
  endfunction

  function int outstanding(int unsigned src);
    return os.exists(src) ? os[src] : 0;
  endfunction

  // A transaction about to be sent. A write with a poisoned AW head, or whose AW packet is
  // lost, gets no response and never reaches the AXI port.
  function void expect_txn(ori_si_txn t);
    all_txn.push_back(t);
    if (t.aw_poison || t.aw_lost) return;
    if (!os.exists(t.src)) os[t.src] = 0;
    os[t.src]++;
    if (t.is_write) wr_exp[key(t.src, t.tag)].push_back(t);
    else rd_exp[key(t.src, t.tag)].push_back(t);
  endfunction

  // Response packets and AXI-port counters, sampled at every rising edge.
  task run();
    forever begin
      @(posedge nvif.clk_i);
      if (!nvif.rst_ni) begin
        axi_wr_os = 0;
        axi_rd_os = 0;
        continue;
      end
      if (avif.aw_valid && avif.aw_ready) begin
        axi_wr_os++;
        axi_aw_cnt++;
      end
      if (avif.b_valid && avif.b_ready) axi_wr_os--;
      if (avif.ar_valid && avif.ar_ready) begin
        axi_rd_os++;
        axi_ar_cnt++;
      end
      if (avif.r_valid && avif.r_ready && avif.r_last) axi_rd_os--;
      if (axi_wr_os > axi_wr_os_max) axi_wr_os_max = axi_wr_os;
      if (axi_rd_os > axi_rd_os_max) axi_rd_os_max = axi_rd_os;
      while (sink.pkt_q.size() > 0) take(sink.pkt_q.pop_front());
    end
  endtask

  function void take(ori_ni_packet p);
    ori_si_rx_pkt                r;
    ori_ni_rsp_t                 h;
    bit           [MaxDataW-1:0] beats[$];
    bit           [       127:0] pl   [$];
    if (p.cls != int'(ori_pkg::MsgRsp)) begin
      fail($sformatf("SI sent a packet on class %0d (responses go on VC0)", p.cls));
      return;
    end
    if (p.poison) fail($sformatf("SI sent a poisoned packet to %0d", p.src));
    lay.unpack_rsp(ori_ni_layout::bits_t'(p.payload[0]), h);
    if (h.rest) fail($sformatf("response head to %0d: bits above the fields", p.src));
    r       = new();
    r.is_r  = h.is_r;
    r.dst   = p.src;
    r.tag   = h.tag;
    r.slot  = h.slot;
    r.epoch = h.epoch;
    r.resp  = h.resp;
    r.last  = h.last;
    r.first = h.first;
    r.user  = h.user;
    r.cycle = p.t_tail_ej;
    if (!h.is_r) begin
      if (p.len() != 1) fail($sformatf("B packet of %0d flits (one specified)", p.len()));
      r.beats = 0;
      b_rx[key(r.dst, r.tag)].push_back(r);
      n_b++;
    end else begin
      r.beats = int'(h.beats_m1) + 1;
      if (p.len() != lay.r_flits(r.beats)) begin
        fail($sformatf(
             "%s: %0d flits, the layout gives %0d", r.sprint(), p.len(), lay.r_flits(r.beats)));
      end
      foreach (p.payload[i]) pl.push_back(128'(p.payload[i]));
      lay.parse_r_beats(pl, beats);
      foreach (beats[k]) r.data.push_back(MaxDataW'(beats[k]));
      while (r.data.size() < r.beats) r.data.push_back('0);
      r_rx[key(r.dst, r.tag)].push_back(r);
      n_r_pkts++;
    end
    if (!os.exists(r.dst) || os[r.dst] == 0) begin
      fail($sformatf("%s with nothing outstanding from node %0d", r.sprint(), r.dst));
    end else if (!r.is_r || r.last) begin
      os[r.dst]--;
      if (!slot_busy[r.dst][r.slot]) begin
        fail($sformatf("%s names a slot that its MI does not hold", r.sprint()));
      end
      free_slot(r.dst, r.slot, 1'b0);
    end
  endfunction

  // Oldest R packet of key kk, null when none is left.
  function ori_si_rx_pkt pop_r(int kk);
    if (!r_rx.exists(kk) || r_rx[kk].size() == 0) return null;
    return r_rx[kk].pop_front();
  endfunction

  function bit all_done();
    foreach (os[s]) if (os[s] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function bit [MaxStrbW-1:0] strb_mask();
    return (MaxStrbW'(1) << lay.strb_w()) - 1;
  endfunction

  function bit [MaxDataW-1:0] data_mask();
    return (MaxDataW'(1) << cfg.axi_data_w) - 1;
  endfunction

  function bit [MaxDataW-1:0] lane_bits(bit [MaxStrbW-1:0] strb);
    bit [MaxDataW-1:0] m;
    m = '0;
    for (int unsigned b = 0; b < MaxStrbW; b++) if (strb[b]) m[8*b+:8] = 8'hFF;
    return m;
  endfunction

  // Address fields of a subordinate transaction against the transaction sent.
  function void check_fields(ori_si_txn t, ori_axi_item s);
    bit [63:0] amask;
    bit [ 7:0] umask;
    amask = (64'd1 << cfg.axi_addr_w) - 1;
    umask = (8'd1 << cfg.axi_user_w) - 1;
    if (s.id != (MaxIdW'(t.src) << 4 | MaxIdW'(t.tag)) || (s.addr & amask) != (t.addr & amask) ||
        s.len != t.len || s.size != t.size || s.burst != t.burst || s.lock != t.lock ||
        s.cache != t.cache || s.prot != t.prot || s.qos != t.qos ||
        (s.user & umask) != (t.user & umask) || s.region != 0) begin
      fail({
           $sformatf(
               "%s issued as id=%0h addr=%0h len=%0d size=%0d burst=%0d lock=%0d",
               t.sprint(),
               s.id,
               s.addr,
               s.len,
               s.size,
               s.burst,
               s.lock
           ),
           $sformatf(
               " cache=%0h prot=%0h qos=%0h user=%0h region=%0h",
               s.cache,
               s.prot,
               s.qos,
               s.user,
               s.region
           )
           });
    end
  endfunction

  // AXI4 SI: per ID {source, tag}, the subordinate's transactions and the response packets.
  function void check_axi4();
    ori_axi_item sub_wr[int][$];
    ori_axi_item sub_rd[int][$];
    int          k;
    foreach (sub.done_q[i]) begin
      k = int'(sub.done_q[i].id);
      if (sub.done_q[i].is_write) sub_wr[k].push_back(sub.done_q[i]);
      else sub_rd[k].push_back(sub.done_q[i]);
    end
    if (sub.wlast_errors != 0)
      fail($sformatf("%0d WLAST errors at the subordinate", sub.wlast_errors));
    foreach (sub_wr[kk]) begin
      if (!wr_exp.exists(kk) || sub_wr[kk].size() > wr_exp[kk].size()) begin
        fail($sformatf(
             "subordinate saw %0d writes of ID %0h, %0d expected",
             sub_wr[kk].size(),
             kk,
             wr_exp.exists(
                 kk
             ) ? wr_exp[kk].size() : 0
             ));
      end
    end
    foreach (sub_rd[kk]) begin
      if (!rd_exp.exists(kk) || sub_rd[kk].size() > rd_exp[kk].size()) begin
        fail($sformatf(
             "subordinate saw %0d reads of ID %0h, %0d expected",
             sub_rd[kk].size(),
             kk,
             rd_exp.exists(
                 kk
             ) ? rd_exp[kk].size() : 0
             ));
      end
    end
    foreach (b_rx[kk]) begin
      if (!wr_exp.exists(kk) || b_rx[kk].size() > wr_exp[kk].size()) begin
        fail($sformatf(
             "%0d B packets for key %0h, %0d writes sent",
             b_rx[kk].size(),
             kk,
             wr_exp.exists(
                 kk
             ) ? wr_exp[kk].size() : 0
             ));
      end
    end
    foreach (wr_exp[kk]) check_writes(kk, sub_wr, b_rx);
    foreach (rd_exp[kk]) check_reads(kk, sub_rd);
    foreach (r_rx[kk]) begin
      if (r_rx[kk].size() != 0) begin
        fail($sformatf(
             "%0d R packets left for key %0h after every read matched", r_rx[kk].size(), kk));
      end
    end
  endfunction

  function void check_writes(int kk, ref ori_axi_item sub_wr[int][$],
                             ref ori_si_rx_pkt b_rx_q[int][$]);
    ori_si_txn                   t;
    ori_axi_item                 s;
    ori_si_rx_pkt                b;
    bit           [MaxDataW-1:0] m;
    bit           [         1:0] exp_resp;
    int unsigned                 j;
    j = 0;
    for (int unsigned i = 0; i < wr_exp[kk].size(); i++) begin
      t = wr_exp[kk][i];
      if (t.si_answer) begin
        if (!b_rx_q.exists(kk) || i >= b_rx_q[kk].size()) begin
          fail($sformatf("%s: no B packet", t.sprint()));
        end else begin
          b = b_rx_q[kk][i];
          if (b.resp != ori_pkg::AxiRespSlverr || b.slot != t.slot || b.epoch != t.epoch) begin
            fail($sformatf("%s answered by the SI: %s, expected SLVERR", t.sprint(), b.sprint()));
          end
        end
        continue;
      end
      if (!sub_wr.exists(kk) || j >= sub_wr[kk].size()) begin
        fail($sformatf("%s never reached the subordinate", t.sprint()));
        return;
      end
      s = sub_wr[kk][j];
      j++;
      check_fields(t, s);
      if (s.w_beats != t.beats()) begin
        fail($sformatf("%s: %0d W beats at the subordinate", t.sprint(), s.w_beats));
      end
      for (int unsigned n = 0; n < t.beats() && n < s.w_beats; n++) begin
        if ((s.wstrb[n] & strb_mask()) != (t.exp_strb(n) & strb_mask())) begin
          fail($sformatf(
               "%s beat %0d: WSTRB %0h, expected %0h", t.sprint(), n, s.wstrb[n], t.exp_strb(n)));
        end
        if (s.wpoison_at(n) != t.exp_wpoison(n)) begin
          fail($sformatf(
               "%s beat %0d: WPOISON %0d, expected %0d",
               t.sprint(),
               n,
               s.wpoison_at(
                   n
               ),
               t.exp_wpoison(
                   n
               )
               ));
        end
        m = lane_bits(t.exp_strb(n));
        if ((s.wdata[n] & m) != (t.wdata[n] & m)) begin
          fail($sformatf(
               "%s beat %0d: WDATA %0h, expected %0h under strobes %0h",
               t.sprint(),
               n,
               s.wdata[n],
               t.wdata[n],
               t.exp_strb(
                   n
               )
               ));
        end
      end
      if (!t.w_lost && s.w_beats > 0 &&
          (s.wuser[0] & ((8'd1 << cfg.axi_user_w) - 1)) != t.wuser[0]) begin
        fail($sformatf(
             "%s: WUSER of beat 0 is %0h, expected %0h", t.sprint(), s.wuser[0], t.wuser[0]));
      end
      if (!b_rx_q.exists(kk) || i >= b_rx_q[kk].size()) begin
        fail($sformatf("%s: no B packet", t.sprint()));
        continue;
      end
      b        = b_rx_q[kk][i];
      exp_resp = t.exp_bresp(s.resp[0]);
      if (b.resp != exp_resp || b.user != 0 || b.slot != t.slot || b.epoch != t.epoch) begin
        fail($sformatf("%s: %s, expected resp %0d user 0", t.sprint(), b.sprint(), exp_resp));
      end
    end
  endfunction

  // The R packets of key kk against the subordinate's bursts: per burst, consecutive packets,
  // beats and data as sent by the subordinate, each packet's resp that of its beats, first the
  // burst beat index of its first beat, last on the final packet only, and (AXI4) a new packet
  // only where the response changes.
  function void check_reads(int kk, ref ori_axi_item sub_rd[int][$]);
    ori_si_txn          t;
    ori_axi_item        s;
    ori_si_rx_pkt       p;
    int unsigned        beat;
    bit           [1:0] prev_resp;
    bit                 first;
    int unsigned        j;
    j = 0;
    for (int unsigned i = 0; i < rd_exp[kk].size(); i++) begin
      t = rd_exp[kk][i];
      if (t.si_answer) begin
        check_si_read(kk, t);
        continue;
      end
      if (!sub_rd.exists(kk) || j >= sub_rd[kk].size()) begin
        fail($sformatf("%s never reached the subordinate", t.sprint()));
        return;
      end
      s = sub_rd[kk][j];
      j++;
      check_fields(t, s);
      beat  = 0;
      first = 1'b1;
      while (beat < t.beats()) begin
        if (!r_rx.exists(kk) || r_rx[kk].size() == 0) begin
          fail($sformatf("%s: R packets end at beat %0d", t.sprint(), beat));
          return;
        end
        p = r_rx[kk].pop_front();
        if (p.slot != t.slot || p.epoch != t.epoch) begin
          fail($sformatf("%s: %s carries another slot or epoch", t.sprint(), p.sprint()));
        end
        if (!first && p.resp == prev_resp) begin
          fail($sformatf("%s: %s splits the burst without a response change", t.sprint(), p.sprint()
               ));
        end
        if (!first) n_r_splits++;
        if (int'(p.first) != beat) begin
          fail($sformatf(
               "%s: %s first %0d, its first beat is beat %0d", t.sprint(), p.sprint(), p.first, beat
               ));
        end
        for (int unsigned n = 0; n < p.beats; n++) begin
          if (beat + n >= t.beats()) begin
            fail($sformatf("%s: %s runs past the burst", t.sprint(), p.sprint()));
            break;
          end
          if ((p.data[n] & data_mask()) != (s.rdata[beat+n] & data_mask()) ||
              p.resp != s.resp[beat+n]) begin
            fail($sformatf(
                 "%s beat %0d: %s data %0h, expected %0h resp %0d",
                 t.sprint(),
                 beat + n,
                 p.sprint(),
                 p.data[n],
                 s.rdata[beat+n],
                 s.resp[beat+n]
                 ));
          end
        end
        beat += p.beats;
        if (p.last != (beat >= t.beats())) begin
          fail($sformatf("%s: %s last flag wrong at beat %0d", t.sprint(), p.sprint(), beat));
        end
        if (p.user != 0) fail($sformatf("%s: %s user %0h", t.sprint(), p.sprint(), p.user));
        prev_resp = p.resp;
        first     = 1'b0;
      end
    end
  endfunction

  // A read answered by the SI: len + 1 beats of SLVERR and zero data, last on the final
  // packet, first the index of each packet's first beat, the request's slot and epoch.
  function void check_si_read(int kk, ori_si_txn t);
    ori_si_rx_pkt p;
    int unsigned  beat;
    beat = 0;
    while (beat < t.beats()) begin
      if (!r_rx.exists(kk) || r_rx[kk].size() == 0) begin
        fail($sformatf("%s answered by the SI: R packets end at beat %0d", t.sprint(), beat));
        return;
      end
      p = r_rx[kk].pop_front();
      if (p.resp != ori_pkg::AxiRespSlverr || p.slot != t.slot || p.epoch != t.epoch) begin
        fail($sformatf("%s answered by the SI: %s, expected SLVERR", t.sprint(), p.sprint()));
      end
      if (int'(p.first) != beat) begin
        fail($sformatf(
             "%s answered by the SI: %s first %0d, expected %0d",
             t.sprint(),
             p.sprint(),
             p.first,
             beat
             ));
      end
      foreach (p.data[n]) begin
        if ((p.data[n] & data_mask()) != '0) begin
          fail($sformatf(
               "%s answered by the SI: beat data %0h, expected zero", t.sprint(), p.data[n]));
        end
      end
      beat += p.beats;
      if (p.last != (beat >= t.beats())) begin
        fail($sformatf("%s answered by the SI: %s last flag wrong", t.sprint(), p.sprint()));
      end
    end
  endfunction

endclass
