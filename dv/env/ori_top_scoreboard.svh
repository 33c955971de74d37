// ori_top_scoreboard: end-to-end scoreboard of the top-level tests. Every response is
// predicted when its request is sent, from the model's address map and burst rules
// (ori_model_axi_expect: destination, DECERR on a decode miss, SLVERR for an illegal burst),
// and read data from the reference memory of the destination SI; nothing is taken from the
// design. Checks at the manager: response code of the B and of every R beat, len + 1 R beats
// with RLAST on the last, per-ID order (the agent matches each response to the oldest
// outstanding transaction of its ID and direction, so a reordered response shows as a wrong
// response code, wrong data or a missing subordinate transaction), read data, and that a
// response for a transaction that reached a subordinate comes only after the subordinate
// finished it. Checks at each SI: the address decodes to that SI, the AXI ID carries a
// manager router in its upper bits (AXI4 SIs), single full-width transfers at an AXI4-Lite SI,
// and at the end the number of transfers equals the prediction and the subordinate memories
// equal the reference. A response in error where OKAY was predicted is accepted only when the
// error scoreboard (ori_top_err_sb) attributes it to an uncorrectable injection; such a
// transaction's OKAY read beats are still checked, its write bytes become unknown and its
// SI's transfer count is no longer predicted. A test may force the response of a transaction
// it makes time out (force_timeout).
// AXI5 (architecture, "AXI5 poison and data check"): for every request the poison and
// data-check model (ori_model_axi5_dpi_pkg) predicts, from the WPOISON and check-bit errors the
// manager agent sends and the RPOISON and RDATACHK errors the subordinate agent has been asked
// to drive on it, the response per beat, the RPOISON of every R beat at an AXI5 manager and the
// beats that an AXI5 subordinate sees with WPOISON (or an AXI4-Lite one with WSTRB 0); a
// request with a failed address check at an AXI5 MI is predicted SLVERR from the MI, never
// reaching a subordinate. RPOISON at an AXI5 manager and WPOISON at an AXI5 subordinate must
// appear on exactly the predicted beats (none for a transaction without injection); the
// data-check and address-check events the model predicts go to the error scoreboard
// (expect_axi5).
class ori_top_scoreboard;

  ori_top_cfg cfg;
  ori_top_cov cov;
  ori_top_refmem refmem[MaxPorts];
  ori_axi_subordinate subs[MaxPorts];
  bit [15:0] exp_w5[bit [71:0]][$];  // WPOISON beats expected per SI transfer, in send order
  int unsigned n_axi5_beats;  // beats whose poison was predicted by injection and checked
  bit r5_open[bit [71:0]];  // an open read predicted with a subordinate injection, per transfer
  ori_top_txn txn[int][int];  // [mi][serial]
  int unsigned si_done[bit [71:0]];  // completed SI transfers by {si, write, addr}
  int unsigned exp_si_xfer[MaxPorts];
  int unsigned got_si_xfer[MaxPorts];
  bit counts_valid;
  bit si_counts_valid[MaxPorts];
  ori_top_err_sb esb;
  int unsigned n_timeouts;  // transactions of may_timeout answered by a timeout
  bit keep_si_items;  // record the SI transfers in si_items
  ori_axi_item si_items[MaxPorts][$];
  int unsigned errors;
  int unsigned n_txn;
  int unsigned n_bytes_checked;
  // Latency statistics in endpoint cycles (address handshake to last response)
  int unsigned lat_sum[2];
  int unsigned lat_cnt[2];
  int unsigned lat_max[2];

  function new(ori_top_cfg cfg, ori_top_cov cov, ori_axi_subordinate sub[MaxPorts]);
    this.cfg = cfg;
    this.cov = cov;
    for (int unsigned s = 0; s < cfg.num_si; s++) refmem[s] = new(sub[s], cfg.data_w / 8);
    for (int unsigned s = 0; s < cfg.num_si; s++) subs[s] = sub[s];
    n_axi5_beats = 0;
    counts_valid = 1'b1;
    foreach (si_counts_valid[s]) si_counts_valid[s] = 1'b1;
    esb             = null;
    n_timeouts      = 0;
    keep_si_items   = 1'b0;
    errors          = 0;
    n_txn           = 0;
    n_bytes_checked = 0;
    lat_sum         = '{0, 0};
    lat_cnt         = '{0, 0};
    lat_max         = '{0, 0};
  endfunction

  function void fail(string msg);
    $error("scoreboard: %s", msg);
    errors++;
  endfunction

  function bit [71:0] xfer_key(int unsigned si, bit is_write, bit [63:0] addr);
    return {si[6:0], is_write, addr};
  endfunction

  // Called when the test queues a transaction at manager mi (after the agent's send()).
  function void on_send(int unsigned mi, ori_axi_item it);
    ori_top_txn t;
    int         exp;
    t = new(it, mi);
    exp = ori_model_axi_expect(
        cfg.model_cfg,
        longint'(it.addr),
        int'(it.len),
        int'(it.size),
        int'(it.burst),
        int'(cfg.mi_lite[mi])
    );
    if (exp == ExpectSlverr) begin
      t.exp_resp = ori_pkg::AxiRespSlverr;
    end else if (exp == ExpectDecerr) begin
      t.exp_resp = ori_pkg::AxiRespDecerr;
    end else if (exp >= 0) begin
      t.dest_router = exp;
      t.si          = cfg.si_of_router(exp);
      if (t.si < 0)
        fail($sformatf("model maps %s to router %0d, which has no SI", it.sprint(), exp));
    end else begin
      fail($sformatf("model rejects %s (%0d)", it.sprint(), exp));
    end
    predict_axi5(mi, t, it);
    if (it.is_write && t.si >= 0) refmem[t.si].write_sent(it);
    txn[mi][int'(it.serial)] = t;
  endfunction

  // AXI5 predictions of transaction t from the model (see the class header).
  function void predict_axi5(int unsigned mi, ori_top_txn t, ori_axi_item it);
    bit                 mi5;
    bit                 si5;
    bit                 any;
    bit                 rp;
    bit                 ce;
    int                 v;
    int unsigned        n_evt;
    int unsigned        n_pois;
    ori_axi_subordinate sub;
    mi5   = cfg.mi_axi5[mi];
    // WDATACHK of every beat is checked at an AXI5 MI, of local writes (DECERR, SLVERR, a
    // failed address check) too: one data_chk per beat with a failed lane.
    n_evt = 0;
    if (it.is_write) begin
      for (int unsigned k = 0; k < it.w_beats; k++) begin
        v = ori_model_axi5_w_beat(int'(mi5), 0, int'(it.wpoison_at(k)), int'(it.wchk_err_at(k)), 0);
        if ((v & W5MiEvent) != 0) n_evt++;
      end
      if (n_evt > 0 && esb != null)
        esb.expect_axi5(cfg.mi_router[mi], ori_top_err_sb::Axi5WdataChk, n_evt);
    end
    if (it.addrchk_flip != '0) begin
      if (ori_model_axi5_addr_slverr(int'(mi5), 1) != 0) begin
        t.exp_resp    = ori_pkg::AxiRespSlverr;
        t.si          = -1;
        t.dest_router = -1;
        t.addr_local  = 1'b1;
        if (esb != null) esb.expect_axi5(cfg.mi_router[mi], ori_top_err_sb::Axi5AddrChk, 1);
      end
      return;
    end
    if (t.si < 0) return;
    si5   = cfg.si_axi5[t.si];
    n_evt = 0;
    if (it.is_write) begin
      any = 1'b0;
      for (int unsigned k = 0; k < it.beats() && k < 16; k++) begin
        v = ori_model_axi5_w_beat(int'(mi5), int'(si5), int'(it.wpoison_at(k)),
                                  int'(it.wchk_err_at(k)), 0);
        if ((v & W5Poisoned) != 0) any = 1'b1;
        if ((v & W5SubPoison) != 0) t.exp_sub_wpoison[k] = 1'b1;
        if ((v & W5StrbZero) != 0) t.exp_strb_zero[k] = 1'b1;
      end
      t.poisoned = any;
      t.exp_resp = 2'(ori_model_axi5_bresp(int'(si5), int'(any), int'(t.exp_resp)));
      // Without AXI5 at the SI a poisoned beat is written with WSTRB 0: poison_rsp there.
      if (t.exp_strb_zero != '0 && esb != null)
        esb.expect_poison_rsp(cfg.si_router[t.si], $countones(t.exp_strb_zero));
      // Every write to an AXI5 SI gets its entry (none poisoned, mostly), so that the transfers
      // of one address, which reach the subordinate in send order, each find their own.
      if (cfg.si_axi5[t.si]) exp_w5[xfer_key(t.si, 1'b1, it.addr)].push_back(t.exp_sub_wpoison);
    end else begin
      sub = subs[t.si];
      any = 1'b0;
      // A read of the same start address sent while an injected one is open comes after it at
      // the subordinate (same manager and ID), which takes the injection before it.
      if (r5_open.exists(xfer_key(t.si, 1'b0, it.addr))) return;
      for (int unsigned k = 0; k < it.beats(); k++) begin
        rp = sub.r_poison_map.exists(it.addr) && sub.r_poison_map[it.addr][k];
        ce = sub.r_chk_beat.exists(it.addr) && sub.r_chk_beat[it.addr] == k &&
            sub.r_chk_lanes[it.addr] != '0;
        if (rp || ce) any = 1'b1;
        v = ori_model_axi5_r_beat(int'(si5), int'(mi5), int'(rp), int'(ce), 0, int'(t.exp_resp));
        t.exp_beat_resp.push_back(2'(v));
        t.exp_rpoison.push_back((v & R5Rpoison) != 0);
        if ((v & R5Poisoned) != 0) t.poisoned = 1'b1;
        if ((v & R5SiEvent) != 0) n_evt++;
      end
      if (!any) begin
        t.exp_beat_resp.delete();
        t.exp_rpoison.delete();
      end else begin
        r5_open[xfer_key(t.si, 1'b0, it.addr)] = 1'b1;
      end
      // A poisoned R beat pulses poison_rsp at the MI (with or without AXI5 there).
      if (t.poisoned && esb != null) begin
        n_pois = 0;
        foreach (t.exp_rpoison[k]) n_pois += t.exp_rpoison[k];
        esb.expect_poison_rsp(cfg.mi_router[mi], (n_pois > 0) ? n_pois : it.beats());
      end
      if (n_evt > 0 && esb != null)
        esb.expect_axi5(cfg.si_router[t.si], ori_top_err_sb::Axi5RdataChk, n_evt);
    end
  endfunction

  function int unsigned pending();
    int unsigned n;
    n = 0;
    foreach (txn[m]) n += txn[m].size();
    return n;
  endfunction

  function int unsigned pending_to_si(int si);
    int unsigned n;
    n = 0;
    foreach (txn[m, k]) if (txn[m][k].si == si) n++;
    return n;
  endfunction

  // A transaction completed at manager mi.
  function void on_mi_done(int unsigned mi, ori_axi_item it);
    ori_top_txn  t;
    string       msg;
    int unsigned bad;
    int unsigned lat;
    int unsigned d;
    bit          partial;
    bit          resp_ok;
    if (!txn.exists(mi) || !txn[mi].exists(int'(it.serial))) begin
      fail($sformatf("MI %0d: completed %s was never sent", mi, it.sprint()));
      return;
    end
    t = txn[mi][int'(it.serial)];
    txn[mi].delete(int'(it.serial));
    n_txn++;
    resp_ok = 1'b1;
    if (!check_resp(mi, t, it)) resp_ok = 1'b0;
    if (cfg.mi_axi5[mi] && !it.is_write && !t.affected && !t.forced) check_rpoison(mi, t, it);
    if (!it.is_write && t.si >= 0 && t.exp_rpoison.size() > 0)
      r5_open.delete(xfer_key(t.si, 1'b0, it.addr));
    if (t.si >= 0 && (t.affected || t.forced)) begin
      // No transfer count and no completion order for a transaction lost or answered in
      // error on the way; its write bytes become unknown, its OKAY read beats are checked.
      si_counts_valid[t.si] = 1'b0;
      if (it.is_write) begin
        refmem[t.si].write_end(it, 1'b0);
      end else begin
        bad = refmem[t.si].check_read(it, t.t_sent, msg, n_bytes_checked);
        if (bad > 0)
          fail($sformatf(
               "MI %0d %s from SI %0d: %0d bytes differ, first %s", mi, it.sprint(), t.si, bad, msg
               ));
      end
    end else if (t.si >= 0) begin
      // The subordinate finished this transfer (its first transfer at an AXI4-Lite SI)
      // before the manager got the response.
      if (si_done.exists(
              xfer_key(t.si, it.is_write, it.addr)
          ) && si_done[xfer_key(
              t.si, it.is_write, it.addr
          )] > 0) begin
        si_done[xfer_key(t.si, it.is_write, it.addr)]--;
      end else begin
        fail($sformatf(
             "MI %0d %s: response before SI %0d (router %0d) finished the transfer",
             mi,
             it.sprint(),
             t.si,
             t.dest_router
             ));
      end
      exp_si_xfer[t.si] += cfg.si_lite[t.si] ? it.beats() : 1;
      if (it.is_write) begin
        // Beats written with WSTRB 0 for their poison leave the burst's bytes unknown.
        refmem[t.si].write_end(it, resp_ok && t.exp_strb_zero == '0);
      end else if (resp_ok) begin
        bad = refmem[t.si].check_read(it, t.t_sent, msg, n_bytes_checked);
        if (bad > 0)
          fail($sformatf(
               "MI %0d %s from SI %0d: %0d bytes differ, first %s", mi, it.sprint(), t.si, bad, msg
               ));
      end
    end
    d   = it.is_write ? 0 : 1;
    lat = it.t_done - it.t_addr;
    lat_sum[d] += lat;
    lat_cnt[d]++;
    if (lat > lat_max[d]) lat_max[d] = lat;
    partial = 1'b0;
    if (it.is_write) begin
      foreach (it.wstrb[k]) begin
        if ((it.wstrb[k] & ori_axi_burst::lane_mask(
                it.addr, it.len, it.size, it.burst, k, cfg.data_w / 8
            )) != ori_axi_burst::lane_mask(
                it.addr, it.len, it.size, it.burst, k, cfg.data_w / 8
            )) begin
          partial = 1'b1;
        end
      end
    end
    cov.sample_txn(mi, t.si, it, t.exp_resp, partial);
    if (cfg.log_txn) begin
      $display("PKT mi_router=%0d dest_router=%0d %s resp=%0d cycles=%0d", cfg.mi_router[mi],
               t.dest_router, it.sprint(), t.exp_resp, lat);
    end
  endfunction

  // Response codes and beat count against the prediction; an error where OKAY was predicted
  // goes to the error scoreboard, which may attribute it to an injection (t.affected).
  function bit check_resp(int unsigned mi, ori_top_txn t, ori_axi_item it);
    bit mism;
    bit only_slverr;
    if (it.is_write && it.resp.size() != 1) begin
      fail($sformatf("MI %0d %s: %0d B responses", mi, it.sprint(), it.resp.size()));
      return 1'b0;
    end
    if (!it.is_write && it.rdata.size() != it.beats()) begin
      fail($sformatf(
           "MI %0d %s: %0d R beats expected %0d", mi, it.sprint(), it.rdata.size(), it.beats()));
      return 1'b0;
    end
    mism        = 1'b0;
    only_slverr = 1'b1;
    foreach (it.resp[k]) begin
      if (it.resp[k] != t.exp_at(k)) begin
        mism = 1'b1;
        if (it.resp[k] != ori_pkg::AxiRespSlverr) only_slverr = 1'b0;
      end
    end
    if (!mism) return 1'b1;
    if (t.may_timeout && t.exp_resp == ori_pkg::AxiRespOkay && t.si >= 0) begin
      mism = 1'b0;
      foreach (it.resp[k]) if (it.resp[k] != ori_pkg::AxiRespSlverr) mism = 1'b1;
      if (!mism) begin
        t.forced = 1'b1;
        n_timeouts++;
        return 1'b1;
      end
    end
    if (t.exp_resp == ori_pkg::AxiRespOkay && only_slverr && t.si >= 0 && esb != null && esb.claim(
            cfg.mi_router[mi], t.dest_router, it.is_write, $sformatf("MI %0d %s", mi, it.sprint())
        )) begin
      t.affected = 1'b1;
      $display("%0t SCOREBOARD MI %0d %s: SLVERR attributed to an injection", $time, mi,
               it.sprint());
      return 1'b0;
    end
    foreach (it.resp[k]) begin
      if (it.resp[k] != t.exp_at(k)) begin
        fail($sformatf(
             "MI %0d %s: %s %0d on beat %0d expected %0d",
             mi,
             it.sprint(),
             it.is_write ? "BRESP" : "RRESP",
             it.resp[k],
             k,
             t.exp_at(
                 k
             )
             ));
        break;
      end
    end
    return 1'b0;
  endfunction

  // RPOISON of every R beat at an AXI5 manager: exactly the predicted beats.
  function void check_rpoison(int unsigned mi, ori_top_txn t, ori_axi_item it);
    bit exp;
    for (int unsigned k = 0; k < it.rdata.size(); k++) begin
      exp = (k < t.exp_rpoison.size()) ? t.exp_rpoison[k] : 1'b0;
      if (it.rpoison_at(k) != exp) begin
        fail($sformatf(
             "MI %0d %s: RPOISON %0d on beat %0d, expected %0d",
             mi,
             it.sprint(),
             it.rpoison_at(
                 k
             ),
             k,
             exp
             ));
      end
      if (exp) n_axi5_beats++;
    end
  endfunction

  // The test makes transaction serial of manager mi time out: SLVERR, and its subordinate
  // may still perform it later.
  function void force_timeout(int unsigned mi, int unsigned serial);
    if (!txn.exists(mi) || !txn[mi].exists(int'(serial))) begin
      fail($sformatf("MI %0d: no open transaction %0d to time out", mi, serial));
      return;
    end
    txn[mi][int'(serial)].exp_resp = ori_pkg::AxiRespSlverr;
    txn[mi][int'(serial)].forced   = 1'b1;
  endfunction

  // The test accepts either outcome for transaction serial of manager mi: OKAY with its data,
  // or SLVERR on every beat (a timeout it provokes at the boundary).
  function void allow_timeout(int unsigned mi, int unsigned serial);
    if (!txn.exists(mi) || !txn[mi].exists(int'(serial))) begin
      fail($sformatf("MI %0d: no open transaction %0d", mi, serial));
      return;
    end
    txn[mi][int'(serial)].may_timeout = 1'b1;
  endfunction

  // A transfer completed at SI si (seen by its monitor).
  function void on_si_done(int unsigned si, ori_axi_item it);
    int          region;
    int unsigned src;
    got_si_xfer[si]++;
    if (keep_si_items) si_items[si].push_back(it);
    if (cfg.log_txn)
      $display("%0t SI %0d (router %0d) done %s", $time, si, cfg.si_router[si], it.sprint());
    region = ori_model_axi_match(cfg.model_cfg, longint'(it.addr));
    if (region < 0 || ori_model_axi_region(cfg.model_cfg, region, 2) != cfg.si_router[si]) begin
      fail($sformatf(
           "SI %0d (router %0d): %s does not decode to this SI", si, cfg.si_router[si], it.sprint()
           ));
    end
    if (cfg.si_lite[si]) begin
      if (it.len != 0 || it.size != $clog2(cfg.data_w / 8)) begin
        fail($sformatf("SI %0d (AXI4-Lite): %s is not one full-width transfer", si, it.sprint()));
      end
    end else begin
      src = int'(it.id) >> ori_pkg::TagW;
      if (cfg.mi_of_router(src) < 0) begin
        fail($sformatf("SI %0d: %s ID names router %0d, which has no MI", si, it.sprint(), src));
      end
    end
    if (it.resp.size() == 0 || it.resp[0] != ori_pkg::AxiRespOkay) begin
      fail($sformatf("SI %0d: %s answered non-OKAY by the subordinate", si, it.sprint()));
    end
    if (cfg.si_axi5[si] && it.is_write) check_wpoison(si, it);
    if (!si_done.exists(xfer_key(si, it.is_write, it.addr))) begin
      si_done[xfer_key(si, it.is_write, it.addr)] = 0;
    end
    si_done[xfer_key(si, it.is_write, it.addr)]++;
  endfunction

  // WPOISON of every W beat at an AXI5 subordinate: exactly the beats predicted for the oldest
  // open prediction of this transfer (none when there is none).
  function void check_wpoison(int unsigned si, ori_axi_item it);
    bit [71:0] key;
    bit [15:0] exp;
    bit [15:0] got;
    key = xfer_key(si, 1'b1, it.addr);
    exp = '0;
    if (exp_w5.exists(key) && exp_w5[key].size() > 0) exp = exp_w5[key].pop_front();
    got = '0;
    for (int unsigned k = 0; k < it.wpoison.size() && k < 16; k++) got[k] = it.wpoison_at(k);
    if (got != exp) begin
      fail($sformatf(
           "SI %0d (router %0d): %s with WPOISON on beats 0x%04h, expected 0x%04h",
           si,
           cfg.si_router[si],
           it.sprint(),
           got,
           exp
           ));
    end
    n_axi5_beats += $countones(exp);
  endfunction

  // Every transaction of manager mi that is still open is lost (reset): writes that may have
  // reached a subordinate leave their bytes unknown; transfer counts are no longer predicted.
  function void drop_mi(int unsigned mi);
    if (!txn.exists(mi)) return;
    foreach (txn[mi][k]) begin
      if (txn[mi][k].it.is_write && txn[mi][k].si >= 0)
        refmem[txn[mi][k].si].write_end(txn[mi][k].it, 1'b0);
    end
    if (txn[mi].size() > 0) counts_valid = 1'b0;
    txn.delete(mi);
  endfunction

  // End of test: nothing open, transfer counts and final memory contents.
  function void final_check();
    int unsigned checked;
    if (pending() > 0) fail($sformatf("%0d transactions never completed", pending()));
    foreach (exp_w5[k]) begin
      foreach (exp_w5[k][i]) begin
        if (exp_w5[k][i] != '0) begin
          fail($sformatf(
               "SI %0d: a write at 0x%0h predicted with WPOISON (beats 0x%04h) never seen",
               k[71:65],
               k[63:0],
               exp_w5[k][i]
               ));
        end
      end
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (counts_valid && si_counts_valid[s] && exp_si_xfer[s] != got_si_xfer[s]) begin
        fail($sformatf(
             "SI %0d (router %0d): %0d transfers, expected %0d",
             s,
             cfg.si_router[s],
             got_si_xfer[s],
             exp_si_xfer[s]
             ));
      end
      checked = 0;
      if (refmem[s].check_final(checked) > 0) fail($sformatf("SI %0d memory differs", s));
      n_bytes_checked += checked;
    end
    $display("SCOREBOARD %0d transactions, %0d bytes checked, %0d errors%s", n_txn,
             n_bytes_checked, errors, counts_valid ? "" : " (transfer counts not checked: reset)");
    $display("SCOREBOARD AXI5: %0d poisoned beats predicted and seen", n_axi5_beats);
    for (int d = 0; d < 2; d++) begin
      if (lat_cnt[d] > 0) begin
        $display("SCOREBOARD %s latency: mean %0d max %0d endpoint cycles over %0d",
                 d ? "read" : "write", lat_sum[d] / lat_cnt[d], lat_max[d], lat_cnt[d]);
      end
    end
  endfunction

endclass
