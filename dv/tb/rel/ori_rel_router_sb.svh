// ori_rel_router_sb: scoreboard of the router injection bench. Written from the router
// specification ("Pipeline", "Allocation": a packet keeps its input VC's order and locks its
// output VC until its tail) and the reliability specification ("Error injection").
// Expected flits: every flit a driver sends is expected unchanged on the output port that the
// reference model (ori_model_route over DPI) gives for its packet's head; the bench sends no
// packet with a route error. Injection model: a flit visible on output link o in cycle t
// entered the output link register in cycle t - 1; if inj[o] had arm set and vc equal to the
// flit's VC in that cycle, the flit must carry exactly the masked codeword bits flipped
// (header mask bit b is header codeword bit b, payload mask bit b payload codeword bit b; mask
// bits beyond the codeword widths are ignored), and inj_fire_o[o] must be high in cycle t - 1;
// otherwise the flit is unchanged. Every inj_fire_o pulse must belong to such a flit.
// inj and inj_fire_o are recorded per cycle with record(); output flits wait in a queue until
// the cycle before theirs is recorded, so the order of processes at a clock edge does not
// matter.
class ori_rel_router_sb;

  typedef struct packed {
    ori_pkg::inj_t [ori_pkg::NumPorts-1:0] inj;
    logic [ori_pkg::NumPorts-1:0]          fire;
  } hist_t;

  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned cfg_idx;
  int unsigned router;
  logic [ori_pkg::NumPorts-1:0] port_en;
  ori_link_item expq[ori_pkg::NumPorts][NumVc][ori_pkg::NumPorts][$];
  int order[ori_pkg::NumPorts][NumVc][$];
  int lock[ori_pkg::NumPorts][NumVc];
  int in_route[ori_pkg::NumPorts][NumVc];
  int in_tag[ori_pkg::NumPorts][NumVc];
  int next_tag;
  hist_t hist[longint unsigned];
  longint unsigned last_rec;
  bit have_rec;
  ori_link_item pend_out[$];
  longint unsigned fire_pend[ori_pkg::NumPorts][$];
  longint unsigned flipped[ori_pkg::NumPorts][NumVc];
  longint unsigned fires[ori_pkg::NumPorts];
  longint unsigned out_flits;
  ori_link_item last_flipped;
  int errors;

  function new(int unsigned cfg_index, int unsigned router_id, logic [ori_pkg::NumPorts-1:0] ports);
    this.cfg_idx = cfg_index;
    this.c       = ori_tb_flit_pkg::tb_cfg(cfg_index);
    this.router  = router_id;
    this.port_en = ports;
    this.errors  = 0;
    clear();
  endfunction

  function void clear();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        for (int o = 0; o < ori_pkg::NumPorts; o++) expq[p][v][o].delete();
        order[p][v].delete();
        lock[p][v]     = -1;
        in_route[p][v] = -2;
        in_tag[p][v]   = -1;
        flipped[p][v]  = 0;
      end
      fire_pend[p].delete();
      fires[p] = 0;
    end
    hist.delete();
    pend_out.delete();
    have_rec     = 1'b0;
    last_rec     = 0;
    next_tag     = 0;
    out_flits    = 0;
    last_flipped = null;
  endfunction

  function void fail(string msg);
    $error("rel router scoreboard: %s", msg);
    errors++;
  endfunction

  // Flit-vector mask of an injection word: header codeword bits above the payload codeword,
  // bits beyond the configuration's codeword widths dropped.
  function flit_vec_t inj_flit_mask(ori_pkg::inj_t inj);
    flit_vec_t m;
    m = '0;
    for (int unsigned b = 0; b < c.hdr_cw_w; b++) begin
      if (inj.hdr_mask[b]) m |= hdr_flip(c, b);
    end
    for (int unsigned b = 0; b < c.pl_cw_w; b++) begin
      if (inj.pl_mask[b]) m |= pl_flip(c, b);
    end
    return m;
  endfunction

  function longint unsigned total_flipped();
    longint unsigned n;
    n = 0;
    for (int o = 0; o < ori_pkg::NumPorts; o++) for (int v = 0; v < NumVc; v++) n += flipped[o][v];
    return n;
  endfunction

  function longint unsigned total_fires();
    longint unsigned n;
    n = 0;
    for (int o = 0; o < ori_pkg::NumPorts; o++) n += fires[o];
    return n;
  endfunction

  function int pending_flits();
    int n;
    n = 0;
    for (int p = 0; p < ori_pkg::NumPorts; p++)
    for (int v = 0; v < NumVc; v++)
    for (int o = 0; o < ori_pkg::NumPorts; o++) n += expq[p][v][o].size();
    return n;
  endfunction

  // A flit driven on input port p.
  function void on_in(int unsigned p, ori_link_item it);
    tb_hdr_t      h;
    int           v;
    int           o;
    ori_link_item e;
    v = int'(it.vc);
    h = flit_hdr(c, it.flit);
    if (h.head) begin
      o = ori_model_dpi_pkg::ori_model_route(int'(cfg_idx), int'(router), int'(p), int'(h.dst));
      if (o < 0) fail($sformatf("bench error: input %0d sent a packet with a route error", p));
      in_route[p][v] = o;
      in_tag[p][v]   = next_tag++;
      order[p][v].push_back(in_tag[p][v]);
    end
    if (in_route[p][v] < 0) begin
      fail($sformatf("bench error: input %0d VC %0d flit outside a packet", p, v));
      return;
    end
    e     = it.copy();
    e.tag = in_tag[p][v];
    expq[p][v][in_route[p][v]].push_back(e);
    if (h.tail) in_route[p][v] = -2;
  endfunction

  // inj and inj_fire_o as visible in cycle cyc.
  function void record(longint unsigned cyc, ori_pkg::inj_t [ori_pkg::NumPorts-1:0] inj,
                       logic [ori_pkg::NumPorts-1:0] fire);
    hist_t hv;
    hv.inj    = inj;
    hv.fire   = fire;
    hist[cyc] = hv;
    if (hist.exists(cyc - 64)) hist.delete(cyc - 64);
    last_rec = cyc;
    have_rec = 1'b1;
    for (int o = 0; o < ori_pkg::NumPorts; o++) begin
      if ($isunknown(fire[o])) begin
        fail($sformatf("cycle %0d: inj_fire_o[%0d] unknown", cyc, o));
      end else if (fire[o]) begin
        fires[o]++;
        if (!port_en[o]) fail($sformatf("cycle %0d: inj_fire_o of absent port %0d", cyc, o));
        if (!inj[o].arm) fail($sformatf("cycle %0d: inj_fire_o[%0d] without arm", cyc, o));
        fire_pend[o].push_back(cyc);
      end
    end
    process();
    // A fire pulse in cycle f belongs to a flit visible in f + 1, reported by its receiver at
    // the edge that records f + 1 at the latest.
    for (int o = 0; o < ori_pkg::NumPorts; o++) begin
      while (fire_pend[o].size() != 0 && fire_pend[o][0] + 2 < cyc) begin
        fail($sformatf(
             "inj_fire_o[%0d] in cycle %0d without a flipped flit on that port", o, fire_pend[o][0]
             ));
        void'(fire_pend[o].pop_front());
      end
    end
  endfunction

  // A flit received on output port o.
  function void on_out(int unsigned o, ori_link_item it);
    ori_link_item e;
    e      = it.copy();
    e.port = o;
    pend_out.push_back(e);
    process();
  endfunction

  function void process();
    while (pend_out.size() != 0 && have_rec && pend_out[0].cycle <= last_rec + 1) begin
      check_out(pend_out.pop_front());
    end
  endfunction

  function void check_out(ori_link_item it);
    int unsigned   o;
    int            v;
    int            p;
    bit            armed;
    flit_vec_t     m;
    flit_vec_t     obs;
    ori_pkg::inj_t inj;
    ori_link_item  e;
    tb_hdr_t       h;
    o = it.port;
    v = int'(it.vc);
    out_flits++;
    if (!hist.exists(it.cycle - 1)) begin
      fail($sformatf("output %0d cycle %0d: no injection record for the previous cycle", o, it.cycle
           ));
      return;
    end
    inj   = hist[it.cycle-1].inj[o];
    armed = inj.arm && (int'(inj.vc) == v);
    m     = armed ? inj_flit_mask(inj) : '0;
    obs   = it.flit ^ m;
    if (armed) begin
      flipped[o][v]++;
      if (fire_pend[o].size() != 0 && fire_pend[o][0] == it.cycle - 1) begin
        void'(fire_pend[o].pop_front());
      end else begin
        fail($sformatf(
             "output %0d VC %0d: flit of cycle %0d flipped (armed) but no inj_fire_o in cycle %0d",
             o,
             v,
             it.cycle,
             it.cycle - 1
             ));
      end
    end
    h = flit_hdr(c, obs);
    p = lock[o][v];
    if (p < 0) begin
      for (int q = 0; q < ori_pkg::NumPorts; q++) begin
        if (expq[q][v][o].size() != 0 && expq[q][v][o][0].flit == obs &&
            order[q][v].size() != 0 && order[q][v][0] == expq[q][v][o][0].tag) begin
          p = q;
        end
      end
      if (p < 0 || !h.head) begin
        fail($sformatf(
             {
               "output %0d VC %0d cycle %0d: flit %h (mask %h applied) is not the",
               " head of the oldest packet of any input VC"
             },
             o,
             v,
             it.cycle,
             it.flit,
             m
             ));
        return;
      end
      void'(order[p][v].pop_front());
      lock[o][v] = p;
    end
    if (expq[p][v][o].size() == 0 || expq[p][v][o][0].flit != obs) begin
      fail($sformatf(
           {
             "output %0d VC %0d cycle %0d: flit %h, mask %h (armed %0d), expected",
             " %h ^ mask from input %0d"
           },
           o,
           v,
           it.cycle,
           it.flit,
           m,
           armed,
           (expq[p][v][o].size() == 0) ? flit_vec_t'(0) : expq[p][v][o][0].flit,
           p
           ));
      return;
    end
    e = expq[p][v][o].pop_front();
    if (armed) begin
      last_flipped           = it.copy();
      last_flipped.flip_mask = m;
      last_flipped.tag       = e.tag;
    end
    if (h.tail) lock[o][v] = -1;
  endfunction

  function void check_done(string where);
    process();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        for (int o = 0; o < ori_pkg::NumPorts; o++) begin
          if (expq[p][v][o].size() != 0) begin
            fail($sformatf(
                 "%s: %0d flits from input %0d VC %0d to output %0d never left",
                 where,
                 expq[p][v][o].size(),
                 p,
                 v,
                 o
                 ));
          end
        end
      end
      if (fire_pend[p].size() != 0) begin
        fail($sformatf(
             "%s: %0d inj_fire_o pulses on port %0d without a flipped flit",
             where,
             fire_pend[p].size(),
             p
             ));
      end
    end
    if (pend_out.size() != 0)
      fail($sformatf("%s: %0d output flits unchecked", where, pend_out.size()));
  endfunction

endclass
