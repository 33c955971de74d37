// ori_rel_net_test: error injection at one router's output port in the network (reliability
// specification, "Error injection"; router specification, "Errors"; network document,
// "ori_ni_flit_port"). The test drives inj per router and output port in the place of the
// error-log nodes and clears arm at the clock edge that samples inj_fire_o high (every = 0).
// Each trial picks an endpoint pair and a message class, walks the reference model's route,
// arms an injection on VC = class at the output port of a random router on the path toward
// the next router, and sends one packet of 2 to 4 flits on that class while background
// packets of the other classes run between random endpoints (all checked end to end). With
// nothing else on that VC the packet's head is the flipped flit. Kinds:
//   hdr1: one header codeword bit: packet delivered intact; exactly one event in the network,
//         ErrHdrCorr at the next router's input port, VC, syndrome = the bit's H column,
//         SrcID and DestID of the packet;
//   pl1:  one payload codeword bit: as hdr1 with ErrPlCorr on the payload side;
//   pl2:  two payload bits: the packet arrives poisoned at the destination NI, its head's
//         payload as received; exactly one event, ErrPlUncorr at the next router's input;
//   hdr2: two header bits on the head flit: the packet vanishes (nothing at the destination);
//         exactly one event, ErrHdrUncorr at the next router's input (body flits are drained
//         silently); then every endpoint link's credit balance is zero and a credit probe of
//         the same path and class (sink stalled) takes exactly the specified buffering,
//         2 + routers * vc_depth + ni_depth flits, so no credit was lost, and delivers them.
// 24 trials inject at router output ports; 8 more at the source NI flit port's injection link
// (after encoding), where the next router is the first of the path and its input port Local.
// Every trial also checks one inj_fire_o pulse, on the armed port only.
class ori_rel_net_test;

  localparam int unsigned NumCls = ori_pkg::NumClasses;

  int unsigned              cfg_idx;
  ori_pkg::cfg_t            cfg;
  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned              num_routers;
  virtual ori_rel_net_if    nvif;
  virtual ori_net_mon_if    mon;
  ori_ni_source             src               [                  $];
  ori_ni_sink               snk               [                  $];
  int unsigned              ep_node           [                  $];
  ori_rel_net_evt           events            [                  $];
  ori_ni_packet             expq[int unsigned]                      [                $];
  int unsigned              fires             [ori_pkg::MaxRouters] [ori_pkg::NumPorts];
  int unsigned              ni_fires          [ori_pkg::MaxRouters];
  int unsigned              next_id;
  int unsigned              outstanding;
  int unsigned              delivered;
  bit                       bg_on;
  int unsigned              bg_cls_excl;
  int                       errors;
  int unsigned              trials;
  int unsigned              probes;

  function new(int unsigned model_cfg, ori_pkg::cfg_t net_cfg, virtual ori_rel_net_if net_vif,
               virtual ori_net_mon_if mon_vif);
    cfg_idx     = model_cfg;
    cfg         = net_cfg;
    c           = ori_tb_flit_pkg::tb_cfg(model_cfg);
    num_routers = ori_pkg::num_routers(net_cfg);
    nvif        = net_vif;
    mon         = mon_vif;
    next_id     = 0;
    outstanding = 0;
    delivered   = 0;
    bg_on       = 1'b0;
    bg_cls_excl = 0;
    errors      = 0;
    trials      = 0;
    probes      = 0;
    for (int r = 0; r < ori_pkg::MaxRouters; r++) begin
      ni_fires[r] = 0;
      for (int p = 0; p < ori_pkg::NumPorts; p++) fires[r][p] = 0;
    end
  endfunction

  function void fail(string msg);
    errors++;
    $error("rel net test: cycle %0d: %s", nvif.cycle, msg);
  endfunction

  function void connect(virtual ori_ni_if bus);
    ori_ni_source s;
    ori_ni_sink   k;
    int unsigned  e;
    e = ep_node.size();
    ep_node.push_back(ori_pkg::ep_router(cfg, e));
    s = new($sformatf("source%0d", ep_node[e]), bus);
    k = new($sformatf("sink%0d", ep_node[e]), bus, ep_node[e]);
    src.push_back(s);
    snk.push_back(k);
  endfunction

  task start();
    nvif.inj    <= '0;
    nvif.ni_inj <= '0;
    foreach (src[e]) begin
      automatic int unsigned ee = e;
      fork
        src[ee].run();
        snk[ee].run();
      join_none
    end
    fork
      monitor();
      background();
    join_none
  endtask

  function int unsigned key(int unsigned s, int unsigned d, int unsigned cls);
    return (s * ori_pkg::MaxRouters + d) * NumCls + cls;
  endfunction

  // Events, fire pulses (with the emulated node's arm clear) and delivered packets.
  task monitor();
    ori_rel_net_evt ev;
    ori_ni_packet   got;
    ori_ni_packet   exp;
    string          msg;
    forever begin
      @(posedge nvif.clk_i);
      if (nvif.rst_ni !== 1'b1) continue;
      for (int unsigned r = 0; r < num_routers; r++) begin
        for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) begin
          if (nvif.hdr_err[r][p].kind != ori_pkg::ErrNone) begin
            ev = new(r, p, 1'b0, 1'b0, nvif.hdr_err[r][p], nvif.cycle);
            events.push_back(ev);
          end
          if (nvif.pl_err[r][p].kind != ori_pkg::ErrNone) begin
            ev = new(r, p, 1'b0, 1'b1, nvif.pl_err[r][p], nvif.cycle);
            events.push_back(ev);
          end
          if (nvif.fire[r][p] === 1'b1) begin
            fires[r][p]++;
            if (!nvif.inj[r][p].arm) fail($sformatf("router %0d port %0d: fire without arm", r, p));
            nvif.inj[r][p].arm <= 1'b0;
          end
        end
        if (nvif.ni_hdr_err[r].kind != ori_pkg::ErrNone) begin
          ev = new(r, 0, 1'b1, 1'b0, nvif.ni_hdr_err[r], nvif.cycle);
          events.push_back(ev);
        end
        if (nvif.ni_pl_err[r].kind != ori_pkg::ErrNone) begin
          ev = new(r, 0, 1'b1, 1'b1, nvif.ni_pl_err[r], nvif.cycle);
          events.push_back(ev);
        end
        if (nvif.ni_fire[r] === 1'b1) begin
          ni_fires[r]++;
          if (!nvif.ni_inj[r].arm) fail($sformatf("NI %0d: fire without arm", r));
          nvif.ni_inj[r].arm <= 1'b0;
        end else if (nvif.ni_fire[r] !== 1'b0) begin
          fail($sformatf("NI %0d: inj_fire_o %b", r, nvif.ni_fire[r]));
        end
      end
      foreach (snk[e]) begin
        while (snk[e].pkt_q.size() != 0) begin
          got = snk[e].pkt_q.pop_front();
          delivered++;
          if (!expq.exists(
                  key(got.src, got.dst, got.cls)
              ) || expq[key(
                  got.src, got.dst, got.cls
              )].size() == 0) begin
            fail($sformatf(
                 "unexpected packet %0d->%0d class %0d, %0d flits",
                 got.src,
                 got.dst,
                 got.cls,
                 got.len()
                 ));
            continue;
          end
          exp = expq[key(got.src, got.dst, got.cls)].pop_front();
          outstanding--;
          if (!exp.compare(got, msg)) fail($sformatf("%s: %s", exp.sprint(), msg));
          if (got.poison != exp.poison) begin
            fail($sformatf("%s: poison %0d, expected %0d", exp.sprint(), got.poison, exp.poison));
          end
        end
      end
    end
  endtask

  // A packet from endpoint se to de; expected at de unless vanish is set.
  function ori_ni_packet send(int unsigned se, int unsigned de, int unsigned cls, int unsigned len,
                              bit vanish);
    ori_ni_packet pkt;
    ori_ni_packet exp;
    pkt = new(next_id++, ep_node[se], ep_node[de], cls, len, cfg.flit_data_w, 32'(nvif.cycle));
    exp = new(pkt.id, pkt.src, pkt.dst, cls, 0, cfg.flit_data_w, 32'(nvif.cycle));
    foreach (pkt.payload[i]) exp.payload.push_back(pkt.payload[i]);
    if (!vanish) begin
      expq[key(pkt.src, pkt.dst, cls)].push_back(exp);
      outstanding++;
    end
    src[se].send(pkt);
    return exp;
  endfunction

  function int unsigned rand_other(int unsigned se);
    int unsigned de;
    de = $urandom_range(ep_node.size() - 2);
    return (de >= se) ? de + 1 : de;
  endfunction

  // Light traffic on every class except bg_cls_excl, between random endpoint pairs.
  task background();
    int unsigned cls;
    int unsigned se;
    forever begin
      @(posedge nvif.clk_i);
      if (bg_on && nvif.rst_ni === 1'b1 && $urandom_range(99) < 8) begin
        cls = $urandom_range(NumCls - 2);
        if (cls >= bg_cls_excl) cls++;
        se = $urandom_range(ep_node.size() - 1);
        void'(send(se, rand_other(se), cls, $urandom_range(4, 1), 1'b0));
      end
    end
  endtask

  // The route from node s to node d: routers, output port at each, input port at each.
  function void walk(int unsigned s, int unsigned d, output int routers[$], output int outs[$],
                     output int ins[$]);
    int r;
    int in_p;
    int o;
    int n;
    routers.delete();
    outs.delete();
    ins.delete();
    r    = int'(s);
    in_p = int'(ori_pkg::PortLocal);
    for (int hop = 0; hop < 2 * ori_pkg::MaxRouters; hop++) begin
      o = ori_model_dpi_pkg::ori_model_route(int'(cfg_idx), r, in_p, int'(d));
      routers.push_back(r);
      outs.push_back(o);
      ins.push_back(in_p);
      if (o < 0) begin
        fail($sformatf("reference model: no route from %0d to %0d at router %0d", s, d, r));
        return;
      end
      if (o == int'(ori_pkg::PortLocal)) return;
      n    = ori_model_dpi_pkg::ori_model_neighbor(int'(cfg_idx), r, o);
      in_p = -1;
      for (int q = 1; q < ori_pkg::NumPorts; q++) begin
        if (ori_model_dpi_pkg::ori_model_neighbor(int'(cfg_idx), n, q) == r) in_p = q;
      end
      r = n;
    end
    fail($sformatf("route from %0d to %0d does not end", s, d));
  endfunction

  function void total_fires(output int unsigned n);
    n = 0;
    for (int r = 0; r < ori_pkg::MaxRouters; r++) begin
      n += ni_fires[r];
      for (int p = 0; p < ori_pkg::NumPorts; p++) n += fires[r][p];
    end
  endfunction

  // Background traffic pauses until every packet is delivered and the endpoint links are idle.
  task wait_quiet(int unsigned limit, string what);
    int unsigned t0;
    bit          bg;
    bg    = bg_on;
    bg_on = 1'b0;
    t0    = 0;
    while ((outstanding != 0 || mon.idle_cycles < 24) && t0 < limit) begin
      @(posedge nvif.clk_i);
      t0++;
    end
    if (outstanding != 0 || mon.idle_cycles < 24) begin
      fail($sformatf("%s: %0d packets not delivered after %0d cycles", what, outstanding, limit));
    end
    bg_on = bg;
  endtask

  function void check_balance(string what);
    foreach (ep_node[e]) begin
      if (snk[e].in_packet()) fail($sformatf("%s: partial packet at %s", what, snk[e].name));
      for (int v = 0; v < NumCls; v++) begin
        if (mon.inj_balance[e][v] != 0 || mon.ej_balance[e][v] != 0) begin
          fail($sformatf(
               "%s: endpoint %0d VC %0d credit balance %0d in, %0d out",
               what,
               ep_node[e],
               v,
               mon.inj_balance[e][v],
               mon.ej_balance[e][v]
               ));
        end
      end
    end
  endfunction

  // Credits of the path se -> de on class cls: with the sink stalled the path takes exactly
  // its buffering (network document and router specification: NI class queue of 2, vc_depth
  // per router input VC, ni_depth at the ejection port).
  task probe(int unsigned se, int unsigned de, int unsigned cls, int unsigned routers, string what);
    int unsigned cap;
    int unsigned base;
    int unsigned t0;
    cap                    = 2 + routers * cfg.vc_depth + cfg.ni_depth;
    snk[de].ready_pct[cls] = 0;
    base                   = src[se].sent_flits_cls[cls];
    for (int unsigned i = 0; i < cap / 2 + 4; i++) void'(send(se, de, cls, 2, 1'b0));
    t0 = 0;
    while (t0 < 60 || nvif.cycle - longint'(src[se].last_acc_cycle) < 40) begin
      @(posedge nvif.clk_i);
      t0++;
      if (t0 > 5000) break;
    end
    probes++;
    if (src[se].sent_flits_cls[cls] - base != cap) begin
      fail($sformatf(
           {
             "%s: probe %0d to %0d class %0d (%0d routers): %0d flits taken with the sink",
             " stalled, expected %0d"
           },
           what,
           ep_node[se],
           ep_node[de],
           cls,
           routers,
           src[se].sent_flits_cls[cls] - base,
           cap
           ));
    end
    snk[de].ready_pct[cls] = 100;
  endtask

  // One injection of the given kind at a random router output port of a random path, or, with
  // at_ni, at the source NI flit port's injection link (next router: the first of the path,
  // input port Local).
  task trial(string kind, bit at_ni);
    int unsigned        se;
    int unsigned        de;
    int unsigned        cls;
    int                 routers      [$];
    int                 outs         [$];
    int                 ins          [$];
    int unsigned        hop;
    int unsigned        rr;
    int unsigned        rn;
    int unsigned        ip;
    int unsigned        op;
    int unsigned        b0;
    int unsigned        b1;
    int unsigned        syn;
    int unsigned        len;
    int unsigned        fires_before;
    int unsigned        fires_after;
    int unsigned        fires_port;
    ori_pkg::inj_t      inj;
    ori_ni_packet       exp;
    ori_rel_net_evt     ev;
    bit                 pl_side;
    ori_pkg::err_type_e want;
    bit                 vanish;
    cw_vec_t            data_flip;
    // Pair with at least two routers on the path.
    do begin
      se = $urandom_range(ep_node.size() - 1);
      de = rand_other(se);
      walk(ep_node[se], ep_node[de], routers, outs, ins);
    end while (routers.size() < 2);
    cls       = $urandom_range(NumCls - 1);
    hop       = $urandom_range(routers.size() - 2);
    rr        = at_ni ? routers[0] : routers[hop];
    rn        = at_ni ? routers[0] : routers[hop+1];
    ip        = at_ni ? ins[0] : ins[hop+1];
    op        = at_ni ? ori_pkg::NumPorts : outs[hop];
    len       = $urandom_range(4, 2);
    inj       = '0;
    inj.arm   = 1'b1;
    inj.vc    = 2'(cls);
    vanish    = 1'b0;
    data_flip = '0;
    unique case (kind)
      "hdr1": begin
        b0               = $urandom_range(c.hdr_cw_w - 1);
        inj.hdr_mask[b0] = 1'b1;
        syn              = secded_col(c.hdr_w, b0);
        pl_side          = 1'b0;
        want             = ori_pkg::ErrHdrCorr;
      end
      "pl1": begin
        b0              = $urandom_range(c.pl_cw_w - 1);
        inj.pl_mask[b0] = 1'b1;
        syn             = secded_col(c.data_w, b0);
        pl_side         = 1'b1;
        want            = ori_pkg::ErrPlCorr;
      end
      "pl2": begin
        b0 = $urandom_range(c.pl_cw_w - 1);
        b1 = $urandom_range(c.pl_cw_w - 2);
        if (b1 >= b0) b1++;
        inj.pl_mask[b0] = 1'b1;
        inj.pl_mask[b1] = 1'b1;
        syn             = secded_col(c.data_w, b0) ^ secded_col(c.data_w, b1);
        pl_side         = 1'b1;
        want            = ori_pkg::ErrPlUncorr;
        if (b0 < c.data_w) data_flip[b0] = 1'b1;
        if (b1 < c.data_w) data_flip[b1] = 1'b1;
      end
      default: begin
        b0 = $urandom_range(c.hdr_cw_w - 1);
        b1 = $urandom_range(c.hdr_cw_w - 2);
        if (b1 >= b0) b1++;
        inj.hdr_mask[b0] = 1'b1;
        inj.hdr_mask[b1] = 1'b1;
        syn              = secded_col(c.hdr_w, b0) ^ secded_col(c.hdr_w, b1);
        pl_side          = 1'b0;
        want             = ori_pkg::ErrHdrUncorr;
        vanish           = 1'b1;
      end
    endcase
    // Background traffic on the other classes only; wait for the trial class to be idle.
    bg_cls_excl = cls;
    wait_quiet(20000, {kind, " before"});
    events.delete();
    total_fires(fires_before);
    fires_port = at_ni ? ni_fires[ep_node[se]] : fires[rr][op];
    @(posedge nvif.clk_i);
    if (at_ni) nvif.ni_inj[ep_node[se]] <= inj;
    else nvif.inj[rr][op] <= inj;
    @(posedge nvif.clk_i);
    exp   = send(se, de, cls, len, vanish);
    bg_on = 1'b1;
    if (kind == "pl2") begin
      exp.poison     = 1'b1;
      exp.payload[0] = exp.payload[0] ^ data_flip[ori_ni_agent_pkg::MaxDataW-1:0];
    end
    repeat (150) @(posedge nvif.clk_i);
    // The checks and the credit probe run with the background traffic stopped.
    bg_on = 1'b0;
    wait_quiet(20000, kind);
    repeat (30) @(posedge nvif.clk_i);
    trials++;
    total_fires(fires_after);
    if (fires_after - fires_before != 1 ||
        (at_ni ? ni_fires[ep_node[se]] : fires[rr][op]) - fires_port != 1) begin
      fail($sformatf(
           "%s: %0d fire pulses (%0d on router %0d port %0d), expected 1 there",
           kind,
           fires_after - fires_before,
           (at_ni ? ni_fires[ep_node[se]] : fires[rr][op]) - fires_port,
           rr,
           op
           ));
    end
    if (at_ni ? nvif.ni_inj[ep_node[se]].arm : nvif.inj[rr][op].arm) begin
      fail($sformatf("%s: router %0d port %0d still armed", kind, rr, op));
      nvif.ni_inj[ep_node[se]] <= '0;
      nvif.inj[rr][op]         <= '0;
    end
    if (events.size() != 1) begin
      fail($sformatf(
           {
             "%s at router %0d port %0d (next router %0d input %0d) bits %0d/%0d: %0d events,",
             " expected 1"
           },
           kind,
           rr,
           op,
           rn,
           ip,
           b0,
           b1,
           events.size()
           ));
      foreach (events[i]) $display("  event: %s", events[i].sprint());
    end else begin
      ev = events[0];
      if (ev.ni || ev.router != rn || ev.port != ip || ev.pl != pl_side || ev.evt.kind != want ||
          int'(ev.evt.vc) != int'(cls) || int'(ev.evt.syndrome) != int'(syn) ||
          (!vanish && (int'(ev.evt.src) != int'(ep_node[se]) ||
                       int'(ev.evt.dst) != int'(ep_node[de])))) begin
        fail($sformatf(
             {
               "%s at router %0d port %0d: event %s; expected router %0d port %0d %s %s",
               " vc %0d syndrome %h src %0d dst %0d"
             },
             kind,
             rr,
             op,
             ev.sprint(),
             rn,
             ip,
             pl_side ? "payload" : "header",
             want.name(),
             cls,
             syn,
             ep_node[se],
             ep_node[de]
             ));
      end
    end
    $display(
        "%s",
        $sformatf(
            {"rel net test: trial %0d %s at %s %0d port %0d, %0d -> %0d class %0d: next router %0d",
             " input %0d, %0d events"}, trials, kind, at_ni ? "NI" : "router", rr, op, ep_node[se],
              ep_node[de], cls, rn, ip, events.size()));
    if (vanish) begin
      check_balance(kind);
      if (!mon.balanced()) begin
        for (int unsigned w = 0; w < 2000 && !mon.balanced(); w++) @(posedge nvif.clk_i);
        $display("rel net test: %s: endpoint credit balance %s", kind,
                 mon.balanced() ? "restored later" : "still not restored 2000 cycles later");
      end
      probe(se, de, cls, routers.size(), kind);
      wait_quiet(20000, {kind, " probe"});
      check_balance({kind, " probe"});
    end
  endtask

  task run();
    string kinds[4] = '{"hdr1", "pl1", "pl2", "hdr2"};
    for (int i = 0; i < 24; i++) trial(kinds[i%4], 1'b0);
    for (int i = 0; i < 8; i++) trial(kinds[i%4], 1'b1);
    wait_quiet(20000, "end");
    check_balance("end");
    $display("rel net test: %0d trials, %0d packets delivered, %0d credit probes", trials,
             delivered, probes);
  endtask

endclass
