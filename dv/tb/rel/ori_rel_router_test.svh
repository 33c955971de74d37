// ori_rel_router_test: error injection at the output ports of one ori_router (reliability
// specification, "Error injection"). The bench takes the place of the error-log node: it
// drives inj_i per output port and, for a port armed without `every`, clears arm at the clock
// edge that samples inj_fire_o high, as the node's INJ_CTRL register does.
// Random packet traffic runs on every present input port and VC throughout (routes from the
// reference model, receivers with random backpressure); the scoreboard checks every output
// flit, flipped or not (ori_rel_router_sb). Phases:
//   1. single-bit header flips, every=0: random present output port, VC and header codeword
//      bit (some with junk mask bits beyond the codeword width); the next flit of that VC on
//      that port carries exactly that bit flipped (checked again by the bench SECDED decoder:
//      a single error whose correction gives the sent codeword), one inj_fire_o pulse, arm
//      cleared, every other flit untouched;
//   2. every=1 with a single payload bit on one port and VC for a window under traffic: every
//      flit of that VC on that port flipped, one fire per flit, arm kept;
//   3. double-bit payload flips, every=0: the payload codeword decodes as uncorrectable, the
//      header is unchanged (poison clear: injection is after the payload check);
//   4. reset under traffic with an armed `every` injection, then one more single flip;
//   then a drain: every flit delivered, every credit back, fires equal flipped flits.
class ori_rel_router_test;
  ori_tb_flit_pkg::tb_cfg_t                         c;
  int unsigned                                      cfg_idx;
  int unsigned                                      router;
  logic                     [ori_pkg::NumPorts-1:0] port_en;
  virtual ori_router_ctl_if                         ctl;
  virtual ori_rel_inj_if                            ivif;
  ori_link_driver                                   drv        [ori_pkg::NumPorts];
  ori_link_receiver                                 rcv        [ori_pkg::NumPorts];
  ori_rel_router_sb                                 sb;
  ori_rel_router_in_cb                              in_cb;
  ori_rel_router_out_cb                             out_cb;
  ori_pkg::inj_t                                    inj_q      [ori_pkg::NumPorts];
  bit                                               every_q    [ori_pkg::NumPorts];
  int                                               route_to   [ori_pkg::NumPorts] [$];
  int                                               route_port [ori_pkg::NumPorts] [$];
  bit                                               traffic_on;
  int unsigned                                      rate_pct;
  int                                               errors;
  int unsigned                                      trials;

  function new(int unsigned cfg_index, int unsigned router_id, logic [ori_pkg::NumPorts-1:0] ports,
               virtual ori_router_ctl_if ctl_vif, virtual ori_rel_inj_if inj_vif,
               virtual ori_link_if in_vifs[ori_pkg::NumPorts],
               virtual ori_link_if out_vifs[ori_pkg::NumPorts]);
    int o;
    this.cfg_idx    = cfg_index;
    this.router     = router_id;
    this.c          = ori_tb_flit_pkg::tb_cfg(cfg_index);
    this.port_en    = ports;
    this.ctl        = ctl_vif;
    this.ivif       = inj_vif;
    this.errors     = 0;
    this.traffic_on = 1'b0;
    this.rate_pct   = 30;
    this.trials     = 0;
    sb              = new(cfg_index, router_id, ports);
    in_cb           = new(sb);
    out_cb          = new(sb);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      drv[p] = new(in_vifs[p], p, c.vc_depth);
      rcv[p] = new(out_vifs[p], p, (p == int'(ori_pkg::PortLocal)) ? c.ni_depth : c.vc_depth);
      rcv[p].set_delay(0, 3);
      drv[p].add_cb(in_cb);
      rcv[p].add_cb(out_cb);
      inj_q[p]   = '0;
      every_q[p] = 1'b0;
      // Destinations this input can reach without a route error, from the reference model.
      if (port_en[p]) begin
        for (int d = 0; d < int'(c.num_routers); d++) begin
          o = ori_model_dpi_pkg::ori_model_route(int'(cfg_idx), int'(router), p, d);
          if (o >= 0) begin
            route_to[p].push_back(d);
            route_port[p].push_back(o);
          end
        end
      end
    end
  endfunction

  function void fail(string msg);
    $error("rel router test: cycle %0d: %s", ctl.cycle, msg);
    errors++;
  endfunction

  function void set_inj(int o, ori_pkg::inj_t value, bit every);
    inj_q[o]   = value;
    every_q[o] = every;
    ivif.inj[o] <= value;
  endfunction

  task start();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      automatic int q = p;
      fork
        drv[q].run();
        rcv[q].run();
      join_none
    end
    fork
      monitor();
      traffic();
    join_none
  endtask

  // Per edge: record inj and inj_fire_o of the cycle that ends; emulate the node's arm clear;
  // the router's inputs are clean, so any error event is a failure.
  task monitor();
    ori_pkg::inj_t [ori_pkg::NumPorts-1:0] inj;
    forever begin
      @(posedge ctl.clk_i);
      if (ctl.rst_n === 1'b1) begin
        inj = ivif.inj;
        sb.record(ivif.cycle, inj, ivif.fire);
        for (int o = 0; o < ori_pkg::NumPorts; o++) begin
          if (ivif.fire[o] === 1'b1 && !every_q[o] && inj_q[o].arm) begin
            inj_q[o].arm = 1'b0;
            ivif.inj[o].arm <= 1'b0;
          end
          if (ctl.hdr_err[o].kind != ori_pkg::ErrNone ||
              ctl.pl_err[o].kind != ori_pkg::ErrNone) begin
            fail($sformatf("error event on input port %0d (inputs carry clean flits)", o));
          end
        end
      end
    end
  endtask

  // One packet from input p on VC v to the route's index-th destination.
  function void push_pkt(int p, int v, int idx);
    ori_link_item it;
    tb_hdr_t      h;
    int unsigned  len;
    int unsigned  dst;
    cw_vec_t      pl;
    len = $urandom_range(4, 1);
    dst = route_to[p][idx];
    for (int unsigned i = 0; i < len; i++) begin
      h  = make_hdr(i == 0, i + 1 == len, 1'b0, v, dst, $urandom_range(c.num_routers - 1));
      pl = cw_vec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      it = new(v, make_flit(c, h, pl));
      drv[p].push(it);
    end
  endfunction

  // A packet on VC v that leaves through output port o, from a random input that routes there.
  function bit push_to(int o, int v);
    int cand_p[$];
    int cand_i[$];
    int k;
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      foreach (route_port[p][i]) begin
        if (route_port[p][i] == o) begin
          cand_p.push_back(p);
          cand_i.push_back(i);
        end
      end
    end
    if (cand_p.size() == 0) return 1'b0;
    k = $urandom_range(cand_p.size() - 1);
    push_pkt(cand_p[k], v, cand_i[k]);
    return 1'b1;
  endfunction

  task traffic();
    forever begin
      @(posedge ctl.clk_i);
      if (traffic_on && ctl.rst_n === 1'b1) begin
        for (int p = 0; p < ori_pkg::NumPorts; p++) begin
          if (port_en[p] && route_to[p].size() != 0 && drv[p].queued() < 6 && $urandom_range(
                  99
              ) < rate_pct) begin
            push_pkt(p, $urandom_range(NumVc - 1), $urandom_range(route_to[p].size() - 1));
          end
        end
      end
    end
  endtask

  function int random_out_port();
    int cand [                $];
    bit reach[ori_pkg::NumPorts];
    for (int o = 0; o < ori_pkg::NumPorts; o++) reach[o] = 1'b0;
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      foreach (route_port[p][i]) reach[route_port[p][i]] = 1'b1;
    end
    for (int o = 0; o < ori_pkg::NumPorts; o++) if (reach[o]) cand.push_back(o);
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // Arm one next-flit injection and wait until arm is cleared; check one flipped flit.
  task single(int o, int v, ori_pkg::inj_t inj, string what, output ori_link_item got);
    longint unsigned prev_cnt[ori_pkg::NumPorts][NumVc];
    int              waited;
    ori_pkg::inj_t   w;
    got = null;
    for (int q = 0; q < ori_pkg::NumPorts; q++)
      for (int u = 0; u < NumVc; u++) prev_cnt[q][u] = sb.flipped[q][u];
    w     = inj;
    w.arm = 1'b1;
    w.vc  = 2'(v);
    @(posedge ctl.clk_i);
    set_inj(o, w, 1'b0);
    sb.last_flipped = null;
    if (!push_to(o, v)) fail($sformatf("%s: no route to output %0d", what, o));
    waited = 0;
    while (inj_q[o].arm && waited < 4000) begin
      @(posedge ctl.clk_i);
      waited++;
    end
    if (inj_q[o].arm) begin
      fail($sformatf("%s: port %0d VC %0d: no inj_fire_o within %0d cycles", what, o, v, waited));
      set_inj(o, '0, 1'b0);
    end
    repeat (6) @(posedge ctl.clk_i);
    trials++;
    for (int q = 0; q < ori_pkg::NumPorts; q++) begin
      for (int u = 0; u < NumVc; u++) begin
        if (sb.flipped[q][u] - prev_cnt[q][u] != ((q == o && u == v) ? 1 : 0)) begin
          fail($sformatf(
               "%s: port %0d VC %0d: %0d flits flipped, expected %0d (armed port %0d VC %0d)",
               what,
               q,
               u,
               sb.flipped[q][u] - prev_cnt[q][u],
               (q == o && u == v) ? 1 : 0,
               o,
               v
               ));
        end
      end
    end
    got = sb.last_flipped;
    if (got == null) fail($sformatf("%s: no flipped flit recorded", what));
  endtask

  task phase_hdr_single(int n);
    ori_pkg::inj_t inj;
    ori_link_item  got;
    secded_res_t   res;
    int            o;
    int            v;
    int unsigned   b;
    for (int i = 0; i < n; i++) begin
      o               = random_out_port();
      v               = $urandom_range(NumVc - 1);
      b               = (i < int'(c.hdr_cw_w)) ? i : $urandom_range(c.hdr_cw_w - 1);
      inj             = '0;
      inj.hdr_mask[b] = 1'b1;
      // Every third trial also sets mask bits beyond the header codeword: they are ignored.
      if (i % 3 == 2) begin
        for (int unsigned k = c.hdr_cw_w; k < ori_pkg::InjHdrMaskW; k++)
        inj.hdr_mask[k] = 1'($urandom());
        for (int unsigned k = c.pl_cw_w; k < ori_pkg::InjPlMaskW; k++)
        inj.pl_mask[k] = 1'($urandom());
      end
      single(o, v, inj, $sformatf("header bit %0d", b), got);
      if (got != null) begin
        res = flit_hdr_decode(c, got.flit);
        if (!res.single || res.syndrome != MaxChkW'(secded_col(
                c.hdr_w, b
            )) || res.cw != flit_hdr_cw(
                c, got.flit ^ got.flip_mask
            )) begin
          fail($sformatf(
               "header bit %0d: output header codeword %h decodes single %0d syndrome %h",
               b,
               flit_hdr_cw(
                   c, got.flit
               ),
               res.single,
               res.syndrome
               ));
        end
        if (flit_pl_cw(c, got.flit ^ got.flip_mask) != flit_pl_cw(c, got.flit)) begin
          fail($sformatf("header bit %0d: payload codeword changed", b));
        end
      end
    end
  endtask

  task phase_pl_double(int n);
    ori_pkg::inj_t inj;
    ori_link_item  got;
    secded_res_t   res;
    int            o;
    int            v;
    int unsigned   b0;
    int unsigned   b1;
    for (int i = 0; i < n; i++) begin
      o  = random_out_port();
      v  = $urandom_range(NumVc - 1);
      b0 = $urandom_range(c.pl_cw_w - 1);
      b1 = $urandom_range(c.pl_cw_w - 2);
      if (b1 >= b0) b1++;
      inj             = '0;
      inj.pl_mask[b0] = 1'b1;
      inj.pl_mask[b1] = 1'b1;
      single(o, v, inj, $sformatf("payload bits %0d %0d", b0, b1), got);
      if (got != null) begin
        res = flit_pl_decode(c, got.flit);
        if (!res.uncorr) begin
          fail(
              $sformatf(
              "payload bits %0d %0d: codeword %h not uncorrectable", b0, b1, flit_pl_cw(c, got.flit)
              ));
        end
        if (flit_hdr_decode(c, got.flit).syndrome != 0 || flit_hdr(c, got.flit).poison) begin
          fail($sformatf(
               "payload bits %0d %0d: header %s changed", b0, b1, hdr_str(flit_hdr(c, got.flit))));
        end
      end
    end
  endtask

  task phase_every(int windows);
    ori_pkg::inj_t   inj;
    longint unsigned prev_cnt;
    longint unsigned fires_before;
    int              o;
    int              v;
    for (int i = 0; i < windows; i++) begin
      o                                        = random_out_port();
      v                                        = $urandom_range(NumVc - 1);
      inj                                      = '0;
      inj.arm                                  = 1'b1;
      inj.vc                                   = 2'(v);
      inj.pl_mask[$urandom_range(c.pl_cw_w-1)] = 1'b1;
      if (i % 2 == 1) inj.hdr_mask[$urandom_range(c.hdr_cw_w-1)] = 1'b1;
      prev_cnt     = sb.flipped[o][v];
      fires_before = sb.fires[o];
      @(posedge ctl.clk_i);
      set_inj(o, inj, 1'b1);
      for (int k = 0; k < 8; k++) void'(push_to(o, v));
      repeat (400) @(posedge ctl.clk_i);
      if (!inj_q[o].arm) fail("every: arm cleared");
      set_inj(o, '0, 1'b0);
      repeat (6) @(posedge ctl.clk_i);
      if (sb.flipped[o][v] - prev_cnt < 8) begin
        fail($sformatf(
             "every: port %0d VC %0d: %0d flits flipped in the window, expected at least 8",
             o,
             v,
             sb.flipped[o][v] - prev_cnt
             ));
      end
      if (sb.fires[o] - fires_before != sb.flipped[o][v] - prev_cnt) begin
        fail($sformatf(
             "every: port %0d: %0d fire pulses for %0d flipped flits",
             o,
             sb.fires[o] - fires_before,
             sb.flipped[o][v] - prev_cnt
             ));
      end
      $display("rel router test: every window port %0d VC %0d: %0d flits flipped", o, v,
               sb.flipped[o][v] - prev_cnt);
    end
  endtask

  task reset_dut(int n);
    @(posedge ctl.clk_i);
    ctl.rst_n <= 1'b0;
    for (int o = 0; o < ori_pkg::NumPorts; o++) set_inj(o, '0, 1'b0);
    repeat (n) @(posedge ctl.clk_i);
    sb.clear();
    ctl.rst_n <= 1'b1;
    @(posedge ctl.clk_i);
  endtask

  function bit quiet();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!drv[p].idle() || !drv[p].credits_full() || !rcv[p].credits_returned()) return 1'b0;
    end
    return sb.pending_flits() == 0;
  endfunction

  task drain(string where);
    int quiet_cycles;
    int waited;
    traffic_on   = 1'b0;
    quiet_cycles = 0;
    waited       = 0;
    while (quiet_cycles < 16 && waited < 20000) begin
      @(posedge ctl.clk_i);
      waited++;
      quiet_cycles = quiet() ? quiet_cycles + 1 : 0;
    end
    if (quiet_cycles < 16)
      fail($sformatf("%s: not quiescent, %0d flits expected", where, sb.pending_flits()));
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!drv[p].credits_full())
        fail($sformatf("%s: input %0d credits not all returned", where, p));
      if (!rcv[p].credits_returned())
        fail($sformatf("%s: output %0d credits not returned", where, p));
    end
    sb.check_done(where);
    if (sb.total_fires() != sb.total_flipped()) begin
      fail($sformatf(
           "%s: %0d inj_fire_o pulses, %0d flipped flits",
           where,
           sb.total_fires(),
           sb.total_flipped()
           ));
    end
  endtask

  task run();
    ori_pkg::inj_t   inj;
    ori_link_item    got;
    longint unsigned flipped_before_reset;
    for (int o = 0; o < ori_pkg::NumPorts; o++) set_inj(o, '0, 1'b0);
    traffic_on = 1'b1;
    repeat (50) @(posedge ctl.clk_i);
    phase_hdr_single(int'(c.hdr_cw_w) + 8);
    phase_every(3);
    phase_pl_double(12);
    // Reset under traffic with an armed every-flit injection.
    inj             = '0;
    inj.arm         = 1'b1;
    inj.vc          = 2'($urandom_range(NumVc - 1));
    inj.hdr_mask[0] = 1'b1;
    set_inj(random_out_port(), inj, 1'b1);
    repeat (120) @(posedge ctl.clk_i);
    flipped_before_reset = sb.total_flipped();
    $display("rel router test: reset under traffic after %0d flipped flits", flipped_before_reset);
    reset_dut(6);
    repeat (50) @(posedge ctl.clk_i);
    if (sb.total_flipped() != 0) fail("flits flipped after reset with inj cleared");
    inj                                        = '0;
    inj.hdr_mask[$urandom_range(c.hdr_cw_w-1)] = 1'b1;
    single(random_out_port(), $urandom_range(NumVc - 1), inj, "after reset", got);
    drain("end");
    $display(
        "%s",
        $sformatf(
            {"rel router test: %0d trials, %0d flits flipped before the reset, after it %0d flits",
             " out, %0d flipped, %0d fires"}, trials, flipped_before_reset, sb.out_flits,
              sb.total_flipped(), sb.total_fires()));
    errors += sb.errors;
    for (int p = 0; p < ori_pkg::NumPorts; p++) errors += drv[p].errors + rcv[p].errors;
  endtask

endclass
