// ori_router_errors_test: directed error cases of the router specification ("Errors", "Route
// computation", "Node registers"). The scoreboard's automatic expectations are off: each case
// states the flits that must leave (computed here with the bench's own SECDED code from the
// specification's rules) and the events that must be reported, then drains and checks
// quiescence (every discarded flit returned its credit).
//   single-bit header and payload errors on every header codeword bit and on sampled payload
//   bits; an uncorrectable header while the input's previous packet is still leaving; an
//   uncorrectable single-flit packet followed by a good head; an uncorrectable header in the
//   middle of a packet (poisoned rebuilt tail, rest discarded); a body flit without a head; a
//   header VC that disagrees with the link valid; an uncorrectable payload (poison set once) and
//   an already poisoned one (no second event); node register accesses: route-table read-back
//   against the reference model, parity error injection (ErrRoute, packet discarded to its
//   tail), an invalid entry, and unmapped addresses.
class ori_router_errors_test;
  ori_router_env            env;
  ori_tb_flit_pkg::tb_cfg_t c;
  string                    name;
  int                       tag;
  int unsigned              in_p;
  int unsigned              out_p;
  int unsigned              dst;

  function new(ori_router_env environment, string test_name);
    this.env  = environment;
    this.c    = environment.c;
    this.name = test_name;
    this.tag  = 1000;
  endfunction

  function ori_link_item mk(int unsigned v, bit head, bit tail, bit poison, int unsigned d,
                            int unsigned s);
    ori_link_item it;
    it = new(
        v,
        make_flit(
            c,
            make_hdr(
                head, tail, poison, v, d, s
            ),
            {
              $urandom, $urandom, $urandom, $urandom, $urandom
            }
        )
    );
    return it;
  endfunction

  // Flits of a packet, intended (no flips yet).
  function void mk_pkt(int unsigned v, int unsigned len, int unsigned d, int unsigned s,
                       ref ori_link_item pkt[$]);
    pkt.delete();
    for (int unsigned i = 0; i < len; i++) pkt.push_back(mk(v, i == 0, i == len - 1, 0, d, s));
  endfunction

  function void send(int unsigned p, ref ori_link_item pkt[$]);
    foreach (pkt[i]) env.drv[p].push(pkt[i]);
  endfunction

  // The whole packet leaves on o unchanged.
  function void expect_pkt(int unsigned p, int unsigned o, ref ori_link_item pkt[$]);
    foreach (pkt[i]) env.sb.expect_flit(p, pkt[i].vc, o, pkt[i], tag);
    tag++;
  endfunction

  function flit_vec_t two_hdr_bits();
    int unsigned a;
    int unsigned b;
    a = $urandom_range(c.hdr_cw_w - 1);
    do b = $urandom_range(c.hdr_cw_w - 1); while (b == a);
    return hdr_flip(c, a) | hdr_flip(c, b);
  endfunction

  function flit_vec_t two_pl_bits();
    int unsigned a;
    int unsigned b;
    a = $urandom_range(c.pl_cw_w - 1);
    do b = $urandom_range(c.pl_cw_w - 1); while (b == a);
    return pl_flip(c, a) | pl_flip(c, b);
  endfunction

  // Header-side event of a flit as it is on the wire; src/dst as received.
  function void expect_hdr_evt(int unsigned p, ori_link_item it, ori_pkg::err_type_e kind);
    secded_res_t r;
    tb_hdr_t     h;
    r = secded_decode(flit_hdr_cw(c, it.on_wire()), c.hdr_w);
    h = hdr_unpack(c, (kind == ori_pkg::ErrHdrCorr) ? r.cw : flit_hdr_cw(c, it.on_wire()));
    env.sb.expect_event(p, 1'b0, kind, it.vc, int'(r.syndrome), int'(h.src), int'(h.dst));
  endfunction

  function void expect_pl_evt(int unsigned p, ori_link_item it, ori_pkg::err_type_e kind);
    secded_res_t r;
    tb_hdr_t     h;
    r = secded_decode(flit_pl_cw(c, it.on_wire()), c.data_w);
    h = flit_hdr(c, it.flit);
    env.sb.expect_event(p, 1'b1, kind, it.vc, int'(r.syndrome), int'(h.src), int'(h.dst));
  endfunction

  function bit pick_route();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!env.port_en[p]) continue;
      for (int d = 0; d < int'(c.num_routers); d++) begin
        if (env.route(p, d) >= 0) begin
          in_p  = p;
          dst   = d;
          out_p = env.route(p, d);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task single_bit();
    ori_link_item pkt[$];
    int unsigned  v;
    for (int unsigned b = 0; b < c.hdr_cw_w; b++) begin
      v = $urandom_range(NumVc - 1);
      mk_pkt(v, 2, dst, 1, pkt);
      expect_pkt(in_p, out_p, pkt);
      pkt[0].flip_mask = hdr_flip(c, b);
      expect_hdr_evt(in_p, pkt[0], ori_pkg::ErrHdrCorr);
      pkt[1].flip_mask = hdr_flip(c, (b + 7) % c.hdr_cw_w);
      expect_hdr_evt(in_p, pkt[1], ori_pkg::ErrHdrCorr);
      send(in_p, pkt);
    end
    env.drain(2000, "single-bit header errors");
    for (int unsigned i = 0; i < 24; i++) begin
      int unsigned b;
      b = (i < 8) ? c.data_w + i % c.pl_chk_w : $urandom_range(c.pl_cw_w - 1);
      v = $urandom_range(NumVc - 1);
      mk_pkt(v, 3, dst, 2, pkt);
      expect_pkt(in_p, out_p, pkt);
      pkt[i%3].flip_mask = pl_flip(c, b);
      expect_pl_evt(in_p, pkt[i%3], ori_pkg::ErrPlCorr);
      send(in_p, pkt);
    end
    env.drain(2000, "single-bit payload errors");
    // Both in one flit: a header and a payload event in the same flit.
    mk_pkt(0, 1, dst, 3, pkt);
    expect_pkt(in_p, out_p, pkt);
    pkt[0].flip_mask = hdr_flip(c, 0) | pl_flip(c, 0);
    expect_hdr_evt(in_p, pkt[0], ori_pkg::ErrHdrCorr);
    expect_pl_evt(in_p, pkt[0], ori_pkg::ErrPlCorr);
    send(in_p, pkt);
    env.drain(500, "header and payload single-bit errors in one flit");
  endtask

  task uncorr_hdr();
    ori_link_item a [$];
    ori_link_item b [$];
    ori_link_item d [$];
    ori_link_item e;
    tb_hdr_t      h;
    // Previous packet still leaving: the output is slow, so packet a waits in the buffer when
    // the bad head of packet b arrives; b is drained to its tail, a and d leave intact.
    env.rcv[out_p].set_delay(3, 3);
    mk_pkt(1, 8, dst, 4, a);
    mk_pkt(1, 4, dst, 4, b);
    mk_pkt(1, 3, dst, 4, d);
    b[0].flip_mask = two_hdr_bits();
    expect_hdr_evt(in_p, b[0], ori_pkg::ErrHdrUncorr);
    expect_pkt(in_p, out_p, a);
    expect_pkt(in_p, out_p, d);
    send(in_p, a);
    send(in_p, b);
    send(in_p, d);
    env.drain(2000, "uncorrectable header behind a leaving packet");
    env.rcv[out_p].set_delay(0, 0);
    // Uncorrectable single-flit packet: draining stops at the next good head.
    mk_pkt(2, 1, dst, 5, b);
    mk_pkt(2, 2, dst, 5, d);
    b[0].flip_mask = two_hdr_bits();
    expect_hdr_evt(in_p, b[0], ori_pkg::ErrHdrUncorr);
    expect_pkt(in_p, out_p, d);
    send(in_p, b);
    send(in_p, d);
    env.drain(500, "uncorrectable single-flit packet");
    // Uncorrectable header in the middle: flit 2 leaves as a poisoned tail rebuilt from the
    // arrival header registers, payload as received; flits 3 and 4 are discarded.
    mk_pkt(0, 5, dst, 6, a);
    mk_pkt(0, 2, dst, 6, d);
    a[2].flip_mask = two_hdr_bits();
    begin
      secded_res_t r;
      r = secded_decode(flit_hdr_cw(c, a[2].on_wire()), c.hdr_w);
      env.sb.expect_event(in_p, 1'b0, ori_pkg::ErrHdrUncorr, 0, int'(r.syndrome), 6, dst);
    end
    env.sb.expect_flit(in_p, 0, out_p, a[0], tag);
    env.sb.expect_flit(in_p, 0, out_p, a[1], tag);
    e           = a[2].copy();
    h           = make_hdr(0, 1, 1, 0, dst, 6);
    e.flit      = replace_hdr(c, a[2].flit, h);
    e.flip_mask = '0;
    env.sb.expect_flit(in_p, 0, out_p, e, tag);
    tag++;
    expect_pkt(in_p, out_p, d);
    send(in_p, a);
    send(in_p, d);
    env.drain(500, "uncorrectable header mid-packet");
    // A body flit without a head: discarded (ErrHdrUncorr, syndrome zero), drain to its tail.
    b.delete();
    b.push_back(mk(1, 0, 0, 0, dst, 7));
    b.push_back(mk(1, 0, 1, 0, dst, 7));
    env.sb.expect_event(in_p, 1'b0, ori_pkg::ErrHdrUncorr, 1, 0, 7, dst);
    mk_pkt(1, 2, dst, 7, d);
    expect_pkt(in_p, out_p, d);
    send(in_p, b);
    send(in_p, d);
    env.drain(500, "body flit without head");
    // Header VC disagrees with the link valid: a bad header (ErrVcMismatch).
    b.delete();
    e      = mk(2, 1, 1, 0, dst, 8);
    e.flit = make_flit(c, make_hdr(1, 1, 0, 1, dst, 8), flit_payload(c, e.flit));
    b.push_back(e);
    env.sb.expect_event(in_p, 1'b0, ori_pkg::ErrVcMismatch, 2, 0, 8, dst);
    mk_pkt(2, 1, dst, 8, d);
    expect_pkt(in_p, out_p, d);
    send(in_p, b);
    send(in_p, d);
    env.drain(500, "header VC mismatch");
  endtask

  task uncorr_pl();
    ori_link_item a [$];
    ori_link_item e;
    tb_hdr_t      h;
    // Poison set once, header re-encoded, payload forwarded as received.
    mk_pkt(1, 3, dst, 9, a);
    a[1].flip_mask = two_pl_bits();
    expect_pl_evt(in_p, a[1], ori_pkg::ErrPlUncorr);
    env.sb.expect_flit(in_p, 1, out_p, a[0], tag);
    e           = a[1].copy();
    h           = flit_hdr(c, a[1].flit);
    h.poison    = 1'b1;
    e.flit      = replace_hdr(c, a[1].on_wire(), h);
    e.flip_mask = '0;
    env.sb.expect_flit(in_p, 1, out_p, e, tag);
    env.sb.expect_flit(in_p, 1, out_p, a[2], tag);
    tag++;
    send(in_p, a);
    env.drain(500, "uncorrectable payload");
    // Already poisoned by an earlier port: forwarded as received, no event.
    a.delete();
    a.push_back(mk(1, 1, 1, 1, dst, 10));
    a[0].flip_mask = two_pl_bits();
    e              = a[0].copy();
    e.flit         = a[0].on_wire();
    e.flip_mask    = '0;
    env.sb.expect_flit(in_p, 1, out_p, e, tag);
    tag++;
    send(in_p, a);
    env.drain(500, "poisoned flit with uncorrectable payload");
  endtask

  function int unsigned tbl_addr(int unsigned d, int unsigned phase);
    return 32'h400 + 4 * (2 * d + phase);
  endfunction

  task node_regs();
    int unsigned  rdata;
    bit           err;
    int           model;
    int unsigned  phase;
    int unsigned  entry;
    bit           par;
    ori_link_item a     [$];
    ori_link_item d     [$];
    env.node_access(1'b0, 32'h000, 0, rdata, err);
    if (!err) env.fail("read of unmapped address 0x000 without err");
    env.node_access(1'b1, 32'h3fc, 1, rdata, err);
    if (!err) env.fail("write of unmapped address 0x3fc without err");
    if (ori_model_dpi_pkg::ori_model_table_entry(int'(c.idx), int'(env.router), 0, 0) < 0) begin
      env.node_access(1'b0, tbl_addr(0, 0), 0, rdata, err);
      if (!err) env.fail("table read on a dimension-order router without err");
      env.node_access(1'b1, tbl_addr(1, 0), 32'h8, rdata, err);
      if (!err) env.fail("table write on a dimension-order router without err");
      return;
    end
    env.node_access(1'b0, tbl_addr(c.num_routers, 0), 0, rdata, err);
    if (!err) env.fail("table read beyond the router count without err");
    // Read-back of every reset-default entry against the reference model.
    for (int unsigned t = 0; t < c.num_routers; t++) begin
      for (int unsigned ph = 0; ph < 2; ph++) begin
        model = ori_model_dpi_pkg::ori_model_table_entry(int'(c.idx), int'(env.router), int'(t),
                                                         int'(ph));
        env.node_access(1'b0, tbl_addr(t, ph), 0, rdata, err);
        par = ^model[3:0];
        if (err || rdata[3:0] != model[3:0] || rdata[4] != par || rdata[5]) begin
          env.fail($sformatf(
                   "table[%0d][%0d]: read %h err %0d, model entry %h parity %0d",
                   t,
                   ph,
                   rdata,
                   err,
                   model[3:0],
                   par
                   ));
        end
      end
    end
    // Parity error injection on the entry used by input in_p for dst.
    phase = ori_model_dpi_pkg::ori_model_in_phase(int'(c.idx), int'(env.router), int'(in_p));
    entry = ori_model_dpi_pkg::ori_model_table_entry(int'(c.idx), int'(env.router), int'(dst),
                                                     int'(phase));
    env.node_access(1'b1, tbl_addr(dst, phase), entry | 32'h100, rdata, err);
    if (err) env.fail("table write with parity injection answered err");
    env.node_access(1'b0, tbl_addr(dst, phase), 0, rdata, err);
    if (err || rdata[3:0] != entry[3:0] || rdata[4] != !(^entry[3:0]) || !rdata[5]) begin
      env.fail($sformatf(
               "injected entry read %h err %0d, expected entry %h parity %0d error 1",
               rdata,
               err,
               entry[3:0],
               !(^entry[3:0])
               ));
    end
    mk_pkt(0, 4, dst, 11, a);
    env.sb.expect_event(in_p, 1'b0, ori_pkg::ErrRoute, 0, 0, 11, dst);
    send(in_p, a);
    env.drain(500, "route-table parity error");
    // Invalid entry: ErrRoute as well.
    env.node_access(1'b1, tbl_addr(dst, phase), entry & 32'h7, rdata, err);
    mk_pkt(2, 1, dst, 12, a);
    env.sb.expect_event(in_p, 1'b0, ori_pkg::ErrRoute, 2, 0, 12, dst);
    send(in_p, a);
    env.drain(500, "invalid route-table entry");
    // Restored entry routes again.
    env.node_access(1'b1, tbl_addr(dst, phase), entry, rdata, err);
    env.node_access(1'b0, tbl_addr(dst, phase), 0, rdata, err);
    if (err || rdata[5:0] != {1'b0, ^entry[3:0], entry[3:0]}) begin
      env.fail($sformatf("restored entry read %h err %0d", rdata, err));
    end
    mk_pkt(0, 3, dst, 13, d);
    expect_pkt(in_p, out_p, d);
    send(in_p, d);
    env.drain(500, "restored route-table entry");
  endtask

  task run();
    if (!pick_route()) begin
      env.fail("no routable destination at this router");
      return;
    end
    $display("%s: error cases on input %0d to destination %0d (output %0d)", name, in_p, dst,
             out_p);
    env.sb.auto_expect = 1'b0;
    env.sb.clear_stats();
    single_bit();
    uncorr_hdr();
    uncorr_pl();
    node_regs();
    $display("%s: error cases done at cycle %0d, %0d events matched, %0d flits checked", name,
             env.ctl.cycle, env.sb.matched_events, env.sb.out_flits);
  endtask

endclass
