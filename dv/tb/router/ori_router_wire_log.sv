// ori_router_wire_log: per-cycle record of everything on the router's wires (input and output
// links, credits, performance events, gated flag, clock-gate probe) and the router
// specification's definitions of the performance events ("Performance events") and of the
// clock-gate enable ("Clock gating") evaluated on that record, for a window of cycles.
// Flits are identified by a serial number in the low SerialW payload bits (the tests number
// every flit they send). The router's internal state that the definitions name is inferred
// from the wires only: a flit on output link p in cycle d was granted in d - 2 and was in stage
// 2 in d - 1 (router specification, "Pipeline"); the credit counter of output VC (p, v) in
// cycle c is its depth minus the grants before c plus the credits that arrived before c; the
// front flit of an input VC is its oldest flit that has arrived and has not been granted
// before c; an output VC is held from the cycle after its head's VC allocation up to and
// including the cycle of its tail's grant. The VC allocation is seen on the wires only when it
// comes with the head's switch grant; a head that is allocated its VC but loses switch
// allocation holds it earlier, so a busy cycle that no other term explains is accepted when it
// lies between the head reaching the front of its input VC and its switch grant (and counted).
//   start()                       fork once: samples every rising edge (and every falling
//                                 edge for the gate probe)
//   now()                         the current cycle
//   check_perf(c0, c1, where)     compare busy, flit and stall of every present output port in
//                                 every cycle of [c0, c1] with the definitions; c0 must be a
//                                 cycle in which the router is empty with every credit home
//   check_gate(c0, c1, hold, where) compare gated_o with the enable of the definition (an
//                                 active cycle is one with a flit or credit on any link of the
//                                 router or a packet between its head's arrival and its tail's
//                                 departure; gated = clkgate_en, no scan, no active cycle in
//                                 the last hold + 1 cycles) and with the probe (no gated-clock
//                                 edge at the end of exactly the gated cycles)
//   sum(p, what, c0, c1)          measured busy (0), flit (1), stall (2) cycles of port p
// Only fault-free traffic to routable destinations: no flit is discarded in the router.
class ori_router_wire_log;
  localparam int unsigned NP = ori_pkg::NumPorts;
  localparam int unsigned SerialW = 24;

  typedef struct {
    int unsigned     serial;
    int unsigned     in_port;
    int unsigned     vc;
    bit              head;
    bit              tail;
    int              out_port;
    longint unsigned arr;       // cycle on the input link
    longint          dep;       // cycle on the output link, -1 while not seen
  } flit_rec_t;

  typedef struct {
    logic [NP-1:0][NumVc-1:0] in_valid;
    logic [NP-1:0][NumVc-1:0] in_credit;
    logic [NP-1:0][NumVc-1:0] out_valid;
    logic [NP-1:0][NumVc-1:0] out_credit;
    logic [NP-1:0]            busy;
    logic [NP-1:0]            flit;
    logic [NP-1:0]            stall;
    logic                     gated;
    logic                     clkgate_en;
    logic                     test_en;
  } cyc_rec_t;

  ori_router_env   env;
  cyc_rec_t        rec[longint unsigned];
  longint unsigned edges_neg[longint unsigned];
  flit_rec_t       flits                       [ $];
  int              by_serial[int unsigned];
  int              in_list                     [NP] [NumVc] [$];
  int              cur_route                   [NP] [NumVc];
  int              errors;
  int              max_report;

  function new(ori_router_env environment);
    env        = environment;
    errors     = 0;
    max_report = 8;
    for (int p = 0; p < NP; p++) for (int v = 0; v < NumVc; v++) cur_route[p][v] = -1;
  endfunction

  function void fail(string msg);
    $error("wire log: %s", msg);
    errors++;
  endfunction

  function longint unsigned now();
    return env.ctl.cycle;
  endfunction

  // Forget every flit and cycle recorded so far (after a reset of the router).
  function void clear();
    rec.delete();
    edges_neg.delete();
    flits.delete();
    by_serial.delete();
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        in_list[p][v].delete();
        cur_route[p][v] = -1;
      end
    end
  endfunction

  task start();
    fork
      sample_rise();
      sample_fall();
    join_none
  endtask

  // At the rising edge that ends cycle c every wire still shows its value of cycle c.
  protected task sample_rise();
    forever begin
      @(posedge env.ctl.clk_i);
      if (env.ctl.rst_n === 1'b1) sample (env.ctl.cycle);
    end
  endtask

  // At the falling edge in cycle c the probe count includes the edge that began c.
  protected task sample_fall();
    forever begin
      @(negedge env.ctl.clk_i);
      edges_neg[env.ctl.cycle] = env.ctl.gclk_edges;
    end
  endtask

  protected function void sample (longint unsigned cyc);
    cyc_rec_t                 r;
    ori_tb_flit_pkg::tb_hdr_t h;
    flit_rec_t                f;
    int unsigned              serial;
    for (int p = 0; p < NP; p++) begin
      r.in_valid[p]   = env.in_vif[p].valid;
      r.in_credit[p]  = env.in_vif[p].credit;
      r.out_valid[p]  = env.out_vif[p].valid;
      r.out_credit[p] = env.out_vif[p].credit;
      r.busy[p]       = env.ctl.perf[p].busy;
      r.flit[p]       = env.ctl.perf[p].flit;
      r.stall[p]      = env.ctl.perf[p].stall;
    end
    r.gated      = env.ctl.gated;
    r.clkgate_en = env.ctl.clkgate_en;
    r.test_en    = env.ctl.scan_mode || env.ctl.scan_en;
    rec[cyc]     = r;
    for (int p = 0; p < NP; p++) begin
      if (!env.port_en[p]) continue;
      for (int v = 0; v < NumVc; v++) begin
        if (r.in_valid[p][v] === 1'b1) begin
          h = ori_tb_flit_pkg::flit_hdr(env.c, env.in_vif[p].flit);
          f.serial =
              int'(ori_tb_flit_pkg::flit_payload(env.c, env.in_vif[p].flit) & ((1 << SerialW) - 1));
          f.in_port = p;
          f.vc = v;
          f.head = h.head;
          f.tail = h.tail;
          if (h.head) cur_route[p][v] = env.route(p, h.dst);
          f.out_port = cur_route[p][v];
          f.arr      = cyc;
          f.dep      = -1;
          if (f.out_port < 0)
            fail($sformatf(
                 "cycle %0d: flit %0d on input %0d VC %0d has no route", cyc, f.serial, p, v));
          if (by_serial.exists(f.serial)) fail($sformatf("serial %0d sent twice", f.serial));
          by_serial[f.serial] = flits.size();
          in_list[p][v].push_back(flits.size());
          flits.push_back(f);
          if (h.tail) cur_route[p][v] = -1;
        end
        if (r.out_valid[p][v] === 1'b1) begin
          serial = int
              '(ori_tb_flit_pkg::flit_payload(env.c, env.out_vif[p].flit) & ((1 << SerialW) - 1));
          if (!by_serial.exists(serial)) begin
            fail($sformatf("cycle %0d: output %0d VC %0d: unknown flit %0d", cyc, p, v, serial));
          end else begin
            flits[by_serial[serial]].dep = longint'(cyc);
          end
        end
      end
    end
  endfunction

  function int unsigned depth(int unsigned p);
    return (p == int'(ori_pkg::PortLocal)) ? env.c.ni_depth : env.c.vc_depth;
  endfunction

  function longint unsigned sum(int unsigned p, int unsigned what, longint unsigned c0,
                                longint unsigned c1);
    longint unsigned n;
    n = 0;
    for (longint unsigned c = c0; c <= c1; c++) begin
      if (!rec.exists(c)) continue;
      case (what)
        0:       n += rec[c].busy[p];
        1:       n += rec[c].flit[p];
        default: n += rec[c].stall[p];
      endcase
    end
    return n;
  endfunction

  // Busy, flit and stall per the router specification, "Performance events".
  function void check_perf(longint unsigned c0, longint unsigned c1, string where);
    int unsigned     n;
    bit              e_flit   [NP] [];
    bit              e_held   [NP] [NumVc] [];
    bit              e_stall  [NP] [];
    bit              e_may    [NP] [];
    longint unsigned early    [NP];
    bit              grant    [NP] [NumVc] [];
    int              cnt      [NP] [NumVc];
    int              ptr      [NP] [NumVc];
    int              head_idx;
    longint          gh;
    longint          gt;
    longint          d;
    int              o;
    int              vv;
    int              ix;
    int              reported;
    bit              held_any;
    bit              e_busy;
    flit_rec_t       f;
    n        = int'(c1 - c0 + 1);
    reported = 0;
    for (int p = 0; p < NP; p++) begin
      e_flit[p]  = new[n];
      e_stall[p] = new[n];
      e_may[p]   = new[n];
      early[p]   = 0;
      for (int v = 0; v < NumVc; v++) begin
        e_held[p][v] = new[n];
        grant[p][v]  = new[n];
        cnt[p][v]    = int'(depth(p));
        ptr[p][v]    = 0;
      end
    end
    // Flit events and grants from the departures; held intervals from the packets.
    foreach (flits[i]) begin
      f = flits[i];
      if (f.dep < 0 || f.out_port < 0) continue;
      d  = f.dep;
      o  = f.out_port;
      vv = int'(f.vc);
      if (d - 1 >= longint'(c0) && d - 1 <= longint'(c1)) begin
        ix            = int'(d - 1 - longint'(c0));
        e_flit[o][ix] = 1'b1;
      end
      if (d - 2 >= longint'(c0) && d - 2 <= longint'(c1)) begin
        ix               = int'(d - 2 - longint'(c0));
        grant[o][vv][ix] = 1'b1;
      end
    end
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        head_idx = -1;
        foreach (in_list[p][v][k]) begin
          f = flits[in_list[p][v][k]];
          if (f.head) head_idx = in_list[p][v][k];
          if (f.tail && head_idx >= 0) begin
            // Held from the cycle after the head's grant to the tail's grant, inclusive.
            o  = flits[head_idx].out_port;
            gh = (flits[head_idx].dep < 0) ? longint'(c1) + 10 : flits[head_idx].dep - 2;
            gt = (f.dep < 0) ? longint'(c1) + 10 : f.dep - 2;
            for (longint c = gh + 1; c <= gt; c++) begin
              if (c >= longint'(c0) && c <= longint'(c1)) begin
                ix               = int'(c - longint'(c0));
                e_held[o][v][ix] = 1'b1;
              end
            end
            head_idx = -1;
          end
        end
        // VC allocation may succeed in a cycle in which the head loses switch allocation; the
        // output VC is then held from the cycle after that allocation, which the wires do not
        // show. Such cycles may count as busy: between the head reaching the front of its
        // input VC and its switch grant.
        foreach (in_list[p][v][k]) begin
          f = flits[in_list[p][v][k]];
          if (!f.head) continue;
          o  = f.out_port;
          gh = (f.dep < 0) ? longint'(c1) + 10 : f.dep - 2;
          gt = longint'(f.arr);
          if (k > 0 && flits[in_list[p][v][k-1]].dep - 2 > gt)
            gt = flits[in_list[p][v][k-1]].dep - 2;
          for (longint c = gt + 1; c <= gh; c++) begin
            if (c >= longint'(c0) && c <= longint'(c1)) begin
              ix           = int'(c - longint'(c0));
              e_may[o][ix] = 1'b1;
            end
          end
        end
        // A packet whose tail has not arrived holds its output VC from its head's grant on.
        if (head_idx >= 0 && flits[head_idx].dep >= 0) begin
          o = flits[head_idx].out_port;
          for (longint c = flits[head_idx].dep - 1; c <= longint'(c1); c++) begin
            if (c >= longint'(c0)) begin
              ix               = int'(c - longint'(c0));
              e_held[o][v][ix] = 1'b1;
            end
          end
        end
        // Skip the flits granted before the window.
        while (ptr[p][v] < in_list[p][v].size() &&
               flits[in_list[p][v][ptr[p][v]]].dep >= 0 &&
               flits[in_list[p][v][ptr[p][v]]].dep - 2 < longint'(c0)) begin
          ptr[p][v]++;
        end
      end
    end
    // Credit stall, cycle by cycle, with the credit counters of the definition.
    for (longint unsigned c = c0; c <= c1; c++) begin
      int unsigned k;
      k = int'(c - c0);
      if (!rec.exists(c)) begin
        fail($sformatf("%s: cycle %0d not recorded", where, c));
        return;
      end
      for (int p = 0; p < NP; p++) begin
        if (!env.port_en[p]) continue;
        for (int v = 0; v < NumVc; v++) begin
          while (ptr[p][v] < in_list[p][v].size() &&
                 flits[in_list[p][v][ptr[p][v]]].dep >= 0 &&
                 flits[in_list[p][v][ptr[p][v]]].dep - 2 < longint'(c)) begin
            ptr[p][v]++;
          end
          if (ptr[p][v] >= in_list[p][v].size()) continue;
          f = flits[in_list[p][v][ptr[p][v]]];
          if (f.arr > c) continue;
          o = f.out_port;
          if (f.head && e_held[o][v][k]) continue;  // waits for VC allocation, not a credit
          if (cnt[o][v] == 0 && rec[c].out_credit[o][v] !== 1'b1) e_stall[o][k] = 1'b1;
        end
      end
      for (int p = 0; p < NP; p++) begin
        for (int v = 0; v < NumVc; v++) begin
          cnt[p][v] = cnt[p][v] - int'(grant[p][v][k]) + int'(rec[c].out_credit[p][v] === 1'b1);
          if (cnt[p][v] < 0 || cnt[p][v] > int'(depth(p))) begin
            fail($sformatf(
                 "%s: cycle %0d: credit count of output %0d VC %0d out of range (%0d)",
                 where,
                 c,
                 p,
                 v,
                 cnt[p][v]
                 ));
            return;
          end
        end
      end
    end
    // Compare.
    for (longint unsigned c = c0; c <= c1; c++) begin
      int unsigned k;
      k = int'(c - c0);
      for (int p = 0; p < NP; p++) begin
        held_any = 1'b0;
        for (int v = 0; v < NumVc; v++) held_any |= e_held[p][v][k];
        if (!env.port_en[p]) begin
          held_any      = 1'b0;
          e_flit[p][k]  = 1'b0;
          e_stall[p][k] = 1'b0;
        end
        e_busy = e_flit[p][k] || held_any || e_stall[p][k];
        if (rec[c].busy[p] === 1'b1 && !e_busy && e_may[p][k]) begin
          early[p]++;
          e_busy = 1'b1;
        end
        if (rec[c].flit[p] !== e_flit[p][k] || rec[c].stall[p] !== e_stall[p][k] ||
            rec[c].busy[p] !== e_busy) begin
          errors++;
          if (reported < max_report) begin
            $error("%s: cycle %0d output %0d: busy %b flit %b stall %b, definition gives %b %b %b",
                   where, c, p, rec[c].busy[p], rec[c].flit[p], rec[c].stall[p], e_busy,
                   e_flit[p][k], e_stall[p][k]);
            reported++;
          end
        end
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (early[p] != 0) begin
        $display("%s: output %0d: %0d busy cycles of an output VC allocated ahead of its head's %s",
                 where, p, early[p], "switch grant");
      end
    end
  endfunction

  // gated_o against the enable of the definition, and against the probe.
  function void check_gate(longint unsigned c0, longint unsigned c1, int unsigned hold,
                           string where);
    bit        act      [longint unsigned];
    bit        e_gated;
    int        reported;
    longint    a;
    longint    e;
    flit_rec_t f;
    int        head_idx;
    reported = 0;
    for (longint unsigned c = (c0 > hold + 1 ? c0 - hold - 1 : 0); c <= c1; c++) begin
      act[c] = 1'b0;
      if (rec.exists(c)) begin
        for (int p = 0; p < NP; p++) begin
          if (!env.port_en[p]) continue;
          if (rec[c].in_valid[p] != '0 || rec[c].in_credit[p] != '0 ||
              rec[c].out_valid[p] != '0 || rec[c].out_credit[p] != '0)
            act[c] = 1'b1;
        end
      end
    end
    // A packet keeps the router active from its head's arrival to its tail's departure.
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        head_idx = -1;
        foreach (in_list[p][v][k]) begin
          f = flits[in_list[p][v][k]];
          if (f.head) head_idx = in_list[p][v][k];
          if (head_idx < 0) continue;
          if (f.tail || k == in_list[p][v].size() - 1) begin
            a = longint'(flits[head_idx].arr);
            e = (f.tail && f.dep >= 0) ? f.dep : longint'(c1);
            for (longint c = a; c <= e; c++) if (act.exists(c)) act[c] = 1'b1;
            head_idx = -1;
          end
        end
      end
    end
    for (longint unsigned c = c0; c <= c1; c++) begin
      if (!rec.exists(c)) begin
        fail($sformatf("%s: cycle %0d not recorded", where, c));
        return;
      end
      e_gated = rec[c].clkgate_en && !rec[c].test_en;
      for (longint unsigned k = 0; k <= hold; k++) begin
        if (c >= k && act.exists(c - k) && act[c-k]) e_gated = 1'b0;
      end
      if (rec[c].gated !== e_gated) begin
        errors++;
        if (reported < max_report) begin
          $error("%s: cycle %0d: gated %b, the clock-gating definition gives %b", where, c,
                 rec[c].gated, e_gated);
          reported++;
        end
      end
      // Probe: the edge that ends cycle c is missing exactly when c is gated.
      if (edges_neg.exists(c) && edges_neg.exists(c + 1)) begin
        if ((edges_neg[c+1] == edges_neg[c]) != (rec[c].gated === 1'b1)) begin
          errors++;
          if (reported < max_report) begin
            $error("%s: cycle %0d: gated %b but the gated clock %0s", where, c, rec[c].gated,
                   (edges_neg[c+1] == edges_neg[c]) ? "had no edge" : "had its edge");
            reported++;
          end
        end
      end else begin
        fail($sformatf("%s: probe of cycle %0d not recorded", where, c));
        return;
      end
    end
  endfunction

  function longint unsigned gated_cycles(longint unsigned c0, longint unsigned c1);
    longint unsigned n;
    n = 0;
    for (longint unsigned c = c0; c <= c1; c++) if (rec.exists(c) && rec[c].gated === 1'b1) n++;
    return n;
  endfunction

endclass
