// ori_top_axi5_test: AXI5 poison and data check at the top level (architecture, "AXI5 poison
// and data check"; test plan, "AXI5 poison and data check"). Every expected response, poison
// and event comes from the reference model through the scoreboards (ori_top_scoreboard,
// ori_top_err_sb); the monitors check the check bits of everything the fabric drives at
// every AXI5 port in every cycle.
//   top_axi5_poison_edge  WPOISON on chosen beats of a 16-beat write to an AXI5 SI (the
//       subordinate sees WPOISON on exactly those beats, data and strobes as sent, B the
//       subordinate's) and of a 4-beat write to an AXI4-Lite SI (those beats written with WSTRB
//       0, B SLVERR); RPOISON from an AXI5 subordinate on chosen beats of an 8-beat read
//       (RPOISON on exactly those beats at the manager, RRESP as received, data as sent); then
//       random traffic of every MI with WPOISON and RPOISON on 20 % of the requests.
//   top_axi5_chk_edge  a flipped WDATACHK bit on each byte lane (one beat each), a flipped
//       RDATACHK bit from the subordinate on each byte lane, a flipped AWADDRCHK and ARADDRCHK
//       bit on each address byte: the data-check beats arrive poisoned (WPOISON at the
//       subordinate, RPOISON at the manager) and each is one error event of its NI, counted
//       and captured; an address-check failure is answered SLVERR by the MI (len + 1 beats for
//       a read), no request reaches any subordinate, and it is logged; then random traffic of
//       every MI with all five injections on 10 % of the requests. The error scoreboard checks
//       every counter through the driver at the end and every capture the interrupt service
//       reads, and the test requires a capture of each of the three error classes.
//   top_axi5_off_hub  the sensor hub, whose interfaces have no AXI5 extensions: the agents of
//       its AXI4 ports drive WPOISON, RPOISON and wrong check bits anyway (the agents drive
//       the AXI5 signals on every port, with or without the extensions), which must change
//       nothing (every response OKAY, data as sent, no event); then the uncorrectable payload
//       cases of ori_top_err_payload_test: a poisoned W beat is written with WSTRB 0 and the
//       B is SLVERR, a poisoned R beat is answered SLVERR, as without the extensions.
// On the edge tests the error scoreboard also checks poison_rsp at every node against the
// poisoned transactions (one per packet with a poisoned beat). +top_txn=n sets the random
// transactions per manager.
class ori_top_axi5_test extends ori_top_err_payload_test;

  bit [MaxPoisonW-1:0] ones;

  function new(ori_top_cfg cfg, string name);
    super.new(cfg, name);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.partial_pct = 30;
    cfg.narrow_pct  = 30;
    cfg.txn_per_mi  = 60;
    void'($value$plusargs("top_txn=%d", cfg.txn_per_mi));
    ones = MaxPoisonW'((1 << ori_model_axi5_poison_w(int'(cfg.data_w))) - 1);
  endfunction

  // The first SI with (axi5) or without the extensions, of the AXI4 kind unless lite; -1 none.
  function int find_si(bit axi5, bit lite);
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (cfg.si_axi5[s] == axi5 && cfg.si_lite[s] == lite) return int'(s);
    end
    return -1;
  endfunction

  // The transfers subordinate s finished so far (its monitor's count of AW and AR handshakes).
  function int unsigned si_requests(int unsigned s);
    return env.mon_si[s].n_aw + env.mon_si[s].n_ar;
  endfunction

  function int unsigned all_si_requests();
    int unsigned n;
    n = 0;
    for (int unsigned s = 0; s < cfg.num_si; s++) n += si_requests(s);
    return n;
  endfunction

  task wait_all(ori_axi_item q[$]);
    foreach (q[i]) wait_done(q[i], 200000);
  endtask

  // Checks of what manager m received for the items of q: RPOISON on exactly the beats of
  // exp_beats (per item) and RRESP OKAY on every beat. The scoreboard checks the same from the
  // model; this is the test's own statement of the directed case.
  function void check_reads(string what, ori_axi_item q[$], bit [15:0] exp_beats[$]);
    foreach (q[i]) begin
      for (int unsigned k = 0; k < q[i].beats(); k++) begin
        if (k >= q[i].resp.size() || q[i].resp[k] != ori_pkg::AxiRespOkay || q[i].rpoison_at(
                k
            ) != exp_beats[i][k]) begin
          fail($sformatf(
               "%s: %s beat %0d: RRESP %0d RPOISON %0d, expected OKAY and %0d",
               what,
               q[i].sprint(),
               k,
               (k < q[i].resp.size()) ? q[i].resp[k] : 2'd0,
               q[i].rpoison_at(
                   k
               ),
               exp_beats[i][k]
               ));
          break;
        end
      end
    end
  endfunction

  function void check_b(string what, ori_axi_item q[$], bit [1:0] exp);
    foreach (q[i]) begin
      if (q[i].resp.size() != 1 || q[i].resp[0] != exp)
        fail($sformatf(
             "%s: %s B %0d, expected %0d",
             what,
             q[i].sprint(),
             (q[i].resp.size() > 0) ? q[i].resp[0] : 2'd0,
             exp
             ));
    end
  endfunction

  // The subordinate transfer of SI s at address a (the last one recorded), null when none.
  function ori_axi_item si_item(int unsigned s, bit is_write, bit [63:0] a);
    ori_axi_item seen;
    seen = null;
    foreach (env.sb.si_items[s][i]) begin
      if (env.sb.si_items[s][i].is_write == is_write && env.sb.si_items[s][i].addr == a)
        seen = env.sb.si_items[s][i];
    end
    return seen;
  endfunction

  task random_traffic(int unsigned pct, int unsigned kinds);
    ori_top_traffic_vseq vseq;
    vseq            = new(env);
    vseq.axi5_pct   = pct;
    vseq.axi5_kinds = kinds;
    vseq.run();
    drain(400000);
    $display("%0t AXI5 random: %0d requests, %s %0d WDATACHK %0d ADDRCHK %0d %s%0d %s%0d", $time,
             vseq.sent, "injections WPOISON", vseq.axi5_sent[0], vseq.axi5_sent[1],
             vseq.axi5_sent[2], "RPOISON ", vseq.axi5_sent[3], "RDATACHK ", vseq.axi5_sent[4]);
    for (int unsigned k = 0; k < 5; k++) begin
      if ((kinds & (1 << k)) != 0 && vseq.axi5_sent[k] == 0)
        fail($sformatf("random traffic made no injection of kind %0d", k));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // top_axi5_poison_edge
  // ------------------------------------------------------------------------------------------
  task poison_cases();
    int                         s5;
    int                         sl;
    ori_axi_item                w5;
    ori_axi_item                wl;
    ori_axi_item                r5;
    ori_axi_item                seen;
    ori_axi_item                q         [$];
    bit          [        15:0] exp       [$];
    bit          [MaxStrbW-1:0] strb_mask;
    bit          [MaxDataW-1:0] data_mask;
    strb_mask = (MaxStrbW'(1) << (cfg.data_w / 8)) - 1;
    data_mask = (MaxDataW'(1) << cfg.data_w) - 1;
    s5        = find_si(1'b1, 1'b0);
    sl        = find_si(1'b0, 1'b1);
    if (!cfg.mi_axi5[0] || s5 < 0 || sl < 0) begin
      fail("the configuration has no AXI5 MI 0, AXI5 SI or AXI4-Lite SI");
      return;
    end
    env.sb.keep_si_items = 1'b1;
    // WPOISON on beats 3 and 9 of a 16-beat write to an AXI5 SI
    w5                   = incr_to(0, s5, 1, 1'b1, 15);
    for (int unsigned k = 0; k < 16; k++) w5.wpoison.push_back((k == 3 || k == 9) ? ones : '0);
    // WPOISON on beat 1 of a 4-beat write to an AXI4-Lite SI
    wl = incr_to(0, sl, 2, 1'b1, 3);
    for (int unsigned k = 0; k < 4; k++) wl.wpoison.push_back((k == 1) ? ones : '0);
    // RPOISON on beats 0 and 7 of an 8-beat read from the AXI5 SI
    r5                                = incr_to(0, s5, 3, 1'b0, 7);
    env.sub[s5].r_poison_map[r5.addr] = 16'h0081;
    env.send(0, w5);
    env.send(0, wl);
    env.send(0, r5);
    wait_done(w5, 200000);
    wait_done(wl, 200000);
    wait_done(r5, 200000);
    drain(200000);
    q.push_back(w5);
    check_b("WPOISON to an AXI5 SI", q, ori_pkg::AxiRespOkay);
    q.delete();
    q.push_back(wl);
    check_b("WPOISON to an AXI4-Lite SI", q, ori_pkg::AxiRespSlverr);
    q.delete();
    q.push_back(r5);
    exp.push_back(16'h0081);
    check_reads("RPOISON from an AXI5 SI", q, exp);
    seen = si_item(s5, 1'b1, w5.addr);
    if (seen == null || seen.wpoison.size() != 16) begin
      fail("WPOISON to an AXI5 SI: the subordinate did not see the 16-beat write");
    end else begin
      for (int unsigned k = 0; k < 16; k++) begin
        if (seen.wpoison_at(
                k
            ) != (k == 3 || k == 9) || ((seen.wstrb[k] ^ w5.wstrb[k]) & strb_mask) != 0 ||
                ((seen.wdata[k] ^ w5.wdata[k]) & data_mask) != 0)
          fail($sformatf(
               "WPOISON to an AXI5 SI: beat %0d WPOISON %0d or data/strobes differ",
               k,
               seen.wpoison_at(
                   k
               )
               ));
      end
    end
    // The AXI4-Lite SI splits the burst: beat 1 is the transfer at the second beat address.
    for (int unsigned k = 0; k < 4; k++) begin
      seen = si_item(sl, 1'b1, wl.addr + 64'(k * cfg.data_w / 8));
      if (seen == null || seen.wstrb.size() != 1) begin
        fail($sformatf("WPOISON to an AXI4-Lite SI: no single transfer for beat %0d", k));
      end else if (k == 1 && (seen.wstrb[0] & strb_mask) != '0) begin
        fail(
            $sformatf(
            "WPOISON to an AXI4-Lite SI: beat 1 written with WSTRB 0x%0h, expected 0", seen.wstrb[0]
            ));
      end else if (k != 1 && ((seen.wstrb[0] ^ wl.wstrb[k]) & strb_mask) != '0) begin
        fail($sformatf("WPOISON to an AXI4-Lite SI: beat %0d strobes differ", k));
      end
    end
    env.sb.keep_si_items = 1'b0;
    $display("%0t AXI5 poison: directed cases done", $time);
    random_traffic(20,
                   ori_top_traffic_vseq::Axi5KindWpoison | ori_top_traffic_vseq::Axi5KindRpoison);
  endtask

  // ------------------------------------------------------------------------------------------
  // top_axi5_chk_edge
  // ------------------------------------------------------------------------------------------
  task chk_cases();
    int                 s5;
    int unsigned        lanes;
    int unsigned        abytes;
    int unsigned        n_before;
    ori_axi_item        wq       [$];
    ori_axi_item        rq       [$];
    ori_axi_item        aq       [$];
    ori_axi_item        it;
    bit          [15:0] exp      [$];
    s5     = find_si(1'b1, 1'b0);
    lanes  = cfg.data_w / 8;
    abytes = cfg.addr_w / 8;
    if (!cfg.mi_axi5[0] || s5 < 0) begin
      fail("the configuration has no AXI5 MI 0 or AXI5 SI");
      return;
    end
    // WDATACHK: lane l flipped on beat l % 4 of a 4-beat write
    for (int unsigned l = 0; l < lanes; l++) begin
      it = incr_to(0, s5, 4, 1'b1, 3, l * 64);
      for (int unsigned k = 0; k < 4; k++)
      it.wchk_flip.push_back((k == l % 4) ? MaxStrbW'(1) << l : '0);
      wq.push_back(it);
      env.send(0, it);
    end
    // RDATACHK: lane l flipped by the subordinate on beat l % 4 of a 4-beat read
    for (int unsigned l = 0; l < lanes; l++) begin
      it                               = incr_to(0, s5, 5, 1'b0, 3, l * 64);
      env.sub[s5].r_chk_beat[it.addr]  = l % 4;
      env.sub[s5].r_chk_lanes[it.addr] = MaxStrbW'(1) << l;
      rq.push_back(it);
      exp.push_back(16'(1 << (l % 4)));
      env.send(0, it);
    end
    wait_all(wq);
    wait_all(rq);
    drain(200000);
    check_b("WDATACHK", wq, ori_pkg::AxiRespOkay);
    check_reads("RDATACHK", rq, exp);
    // Address checks: nothing may reach any subordinate meanwhile.
    n_before = all_si_requests();
    for (int unsigned b = 0; b < abytes; b++) begin
      it              = incr_to(0, s5, 6, 1'b1, 3, b * 64);
      it.addrchk_flip = MaxAddrChkW'(1) << b;
      aq.push_back(it);
      env.send(0, it);
      it              = incr_to(0, s5, 7, 1'b0, 3, b * 64);
      it.addrchk_flip = MaxAddrChkW'(1) << b;
      aq.push_back(it);
      env.send(0, it);
    end
    wait_all(aq);
    drain(200000);
    foreach (aq[i]) begin
      foreach (aq[i].resp[k]) begin
        if (aq[i].resp[k] != ori_pkg::AxiRespSlverr) begin
          fail($sformatf(
               "ADDRCHK: %s beat %0d RESP %0d, expected SLVERR", aq[i].sprint(), k, aq[i].resp[k]));
          break;
        end
      end
    end
    if (all_si_requests() != n_before) begin
      fail($sformatf(
           "ADDRCHK: %0d requests reached subordinates, expected none", all_si_requests() - n_before
           ));
    end
    $display("%0t AXI5 check: directed cases done (%0d lanes, %0d address bytes)", $time, lanes,
             abytes);
    random_traffic(10, 31);
    env.irq.settle(20000);
    for (int unsigned k = 0; k < 3; k++) begin
      if (env.esb.n_axi5_caps[k] == 0)
        fail($sformatf(
             "no capture of AXI5 error class %s was read by the interrupt service",
             ori_top_err_sb::axi5_name(
                 k
             )
             ));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // top_axi5_off_hub
  // ------------------------------------------------------------------------------------------
  task off_cases();
    ori_axi_item q  [$];
    ori_axi_item it;
    int          s4;
    s4 = find_si(1'b0, 1'b0);
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      if (cfg.mi_axi5[m]) fail($sformatf("MI %0d has the AXI5 extensions on the hub", m));
    end
    for (int unsigned s = 0; s < cfg.num_si; s++) begin
      if (cfg.si_axi5[s]) fail($sformatf("SI %0d has the AXI5 extensions on the hub", s));
    end
    if (s4 < 0) begin
      fail("the hub has no AXI4 SI");
      return;
    end
    // The agents drive the AXI5 signals on every port: here they must be ignored.
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      if (cfg.mi_lite[m]) continue;
      it = incr_to(m, s4, 1, 1'b1, 7);
      for (int unsigned k = 0; k < 8; k++) begin
        it.wpoison.push_back((k % 2 == 0) ? ones : '0);
        it.wchk_flip.push_back((k % 3 == 0) ? MaxStrbW'(1) << (k % (cfg.data_w / 8)) : '0);
      end
      q.push_back(it);
      env.send(m, it);
      it              = incr_to(m, s4, 2, 1'b1, 3);
      it.addrchk_flip = MaxAddrChkW'(1);
      q.push_back(it);
      env.send(m, it);
      it                                = incr_to(m, s4, 3, 1'b0, 7);
      env.sub[s4].r_poison_map[it.addr] = 16'h00F0;
      env.sub[s4].r_chk_beat[it.addr]   = 2;
      env.sub[s4].r_chk_lanes[it.addr]  = MaxStrbW'(1);
      q.push_back(it);
      env.send(m, it);
      it              = incr_to(m, s4, 4, 1'b0, 3);
      it.addrchk_flip = MaxAddrChkW'(2);
      q.push_back(it);
      env.send(m, it);
    end
    wait_all(q);
    drain(200000);
    foreach (q[i]) begin
      foreach (q[i].resp[k]) begin
        if (q[i].resp[k] != ori_pkg::AxiRespOkay) begin
          fail($sformatf(
               "AXI5 off: %s beat %0d RESP %0d, expected OKAY", q[i].sprint(), k, q[i].resp[k]));
          break;
        end
      end
    end
    $display("%0t AXI5 off: %0d requests with AXI5 signals driven, all OKAY as without them",
             $time, q.size());
    super.body();
  endtask

  virtual task body();
    // On the edge fabric (link layer with retry) nothing but the AXI5 injections poisons a beat.
    env.esb.check_poison_rsp = (name != "top_axi5_off_hub");
    case (name)
      "top_axi5_poison_edge": poison_cases();
      "top_axi5_chk_edge":    chk_cases();
      "top_axi5_off_hub":     off_cases();
      default:                fail($sformatf("no AXI5 test %s", name));
    endcase
  endtask

endclass
