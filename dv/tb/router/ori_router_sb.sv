// ori_router_sb: scoreboard of the router bench.
// Expected flits are kept per (input port, VC, output port) in arrival order. With
// auto_expect set, every flit a driver sends is expected unchanged on the output port that
// ori_model_route (reference model over DPI) gives for its packet's head; a route of -1 means
// the packet is dropped at the input: an ErrRoute event (port, VC, SrcID, DestID, syndrome 0)
// is expected instead and none of its flits may appear. Tests that inject errors clear
// auto_expect and state the expectations themselves (expect_flit, expect_event).
// Checks on each output flit, per output VC: a head starts a packet that must be the oldest
// unsent packet of some input VC (matched by the exact flit); until its tail, every flit of
// that output VC must be the next flit of the same packet (wormhole, no loss, duplication,
// reordering or corruption); the header VC equals the link's valid VC; the latency (cycle the
// flit is visible on the output link, which the next router sees, minus the cycle it was
// visible on the input link) is recorded.
// Events are matched as a multiset at check time.
class ori_router_sb;
  typedef struct {
    int unsigned       port;
    bit                pl;
    ori_pkg::err_evt_t evt;
  } event_t;

  ori_tb_flit_pkg::tb_cfg_t c;
  int unsigned              router;
  bit                       auto_expect;
  ori_link_item             expq            [ori_pkg::NumPorts] [NumVc] [ori_pkg::NumPorts] [$];
  int                       order           [ori_pkg::NumPorts] [NumVc] [                $];
  int                       lock            [ori_pkg::NumPorts] [NumVc];
  int                       in_route        [ori_pkg::NumPorts] [NumVc];
  int                       in_tag          [ori_pkg::NumPorts] [NumVc];
  event_t                   exp_events      [                $];
  event_t                   obs_events      [                $];
  int                       next_tag;
  longint unsigned          matched_events;
  int                       errors;
  longint unsigned          out_flits;
  longint unsigned          dropped_pkts;
  longint unsigned          min_lat;
  longint unsigned          max_lat;
  longint unsigned          first_out_cycle;
  longint unsigned          last_out_cycle;

  function new(int unsigned cfg_idx, int unsigned router_id);
    this.c              = ori_tb_flit_pkg::tb_cfg(cfg_idx);
    this.router         = router_id;
    this.auto_expect    = 1'b1;
    this.errors         = 0;
    this.next_tag       = 0;
    this.matched_events = 0;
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
      end
    end
    exp_events.delete();
    obs_events.delete();
    clear_stats();
  endfunction

  function void clear_stats();
    out_flits       = 0;
    dropped_pkts    = 0;
    min_lat         = '1;
    max_lat         = 0;
    first_out_cycle = 0;
    last_out_cycle  = 0;
  endfunction

  function void fail(string msg);
    $error("scoreboard: %s", msg);
    errors++;
  endfunction

  // Expected flit: from input port p, VC v, on output port o; tag names its packet.
  function void expect_flit(int unsigned p, int unsigned v, int unsigned o, ori_link_item it,
                            int tag);
    ori_link_item e;
    e     = it.copy();
    e.tag = tag;
    if (flit_hdr(c, e.flit).head) order[p][v].push_back(tag);
    expq[p][v][o].push_back(e);
  endfunction

  function void expect_event(int unsigned port, bit pl, ori_pkg::err_type_e kind, int unsigned vc,
                             int unsigned syndrome, int unsigned src, int unsigned dst);
    event_t e;
    e.port         = port;
    e.pl           = pl;
    e.evt.kind     = kind;
    e.evt.vc       = 2'(vc);
    e.evt.syndrome = ori_pkg::MaxSyndW'(syndrome);
    e.evt.src      = ori_pkg::MaxNodeW'(src & ((1 << c.node_w) - 1));
    e.evt.dst      = ori_pkg::MaxNodeW'(dst & ((1 << c.node_w) - 1));
    exp_events.push_back(e);
  endfunction

  function void observe_event(int unsigned port, bit pl, ori_pkg::err_evt_t evt);
    event_t e;
    e.port = port;
    e.pl   = pl;
    e.evt  = evt;
    obs_events.push_back(e);
  endfunction

  // A flit driven on input port p (driver callback).
  function void on_in(int unsigned p, ori_link_item it);
    ori_tb_flit_pkg::tb_hdr_t h;
    int                       v;
    int                       o;
    if (!auto_expect) return;
    v = int'(it.vc);
    h = flit_hdr(c, it.flit);
    if (h.head) begin
      o = ori_model_dpi_pkg::ori_model_route(int'(c.idx), int'(router), int'(p), int'(h.dst));
      in_route[p][v] = o;
      in_tag[p][v] = next_tag++;
      if (o < 0) begin
        expect_event(p, 1'b0, ori_pkg::ErrRoute, v, 0, int'(h.src), int'(h.dst));
        dropped_pkts++;
      end
    end
    if (in_route[p][v] == -2) begin
      fail($sformatf("input %0d VC %0d: test sent a body flit without a head", p, v));
      return;
    end
    if (in_route[p][v] >= 0) expect_flit(p, v, in_route[p][v], it, in_tag[p][v]);
    if (h.tail) in_route[p][v] = -2;
  endfunction

  // A flit received on output port o (receiver callback).
  function void on_out(int unsigned o, ori_link_item it);
    ori_tb_flit_pkg::tb_hdr_t h;
    ori_link_item             e;
    int                       v;
    int                       p;
    longint unsigned          lat;
    v = int'(it.vc);
    h = flit_hdr(c, it.flit);
    if (int'(h.vc) != v) begin
      fail($sformatf("output %0d cycle %0d: valid VC %0d, header VC %0d", o, it.cycle, v, h.vc));
    end
    p = lock[o][v];
    if (p < 0) begin
      for (int q = 0; q < ori_pkg::NumPorts; q++) begin
        if (expq[q][v][o].size() != 0 && expq[q][v][o][0].flit == it.flit) begin
          if (flit_hdr(c, expq[q][v][o][0].flit).head) p = q;
        end
      end
      if (p < 0) begin
        fail($sformatf(
             "output %0d VC %0d cycle %0d: unexpected flit %h hdr %s",
             o,
             v,
             it.cycle,
             it.flit,
             hdr_str(
                 h
             )
             ));
        return;
      end
      if (order[p][v].size() == 0 || order[p][v][0] != expq[p][v][o][0].tag) begin
        fail($sformatf(
             "output %0d VC %0d cycle %0d: packet %0d of input %0d out of order",
             o,
             v,
             it.cycle,
             expq[p][v][o][0].tag,
             p
             ));
      end else begin
        void'(order[p][v].pop_front());
      end
      lock[o][v] = p;
    end
    if (expq[p][v][o].size() == 0 || expq[p][v][o][0].flit != it.flit) begin
      fail($sformatf(
           {
             "output %0d VC %0d cycle %0d: flit %h hdr %s, expected the next flit",
             " of input %0d: %s"
           },
           o,
           v,
           it.cycle,
           it.flit,
           hdr_str(
               h
           ),
           p,
           (expq[p][v][o].size() == 0) ? "none" : $sformatf(
               "%h", expq[p][v][o][0].flit
           )
           ));
      return;
    end
    e = expq[p][v][o].pop_front();
    if (h.tail) lock[o][v] = -1;
    if (out_flits == 0) first_out_cycle = it.cycle;
    last_out_cycle = it.cycle;
    out_flits++;
    if (e.cycle != 0) begin
      lat = it.cycle - e.cycle;
      if (it.cycle <= e.cycle) begin
        fail($sformatf(
             "output %0d VC %0d cycle %0d: flit left before it arrived (%0d)",
             o,
             v,
             it.cycle,
             e.cycle
             ));
      end
      if (lat < min_lat) min_lat = lat;
      if (lat > max_lat) max_lat = lat;
    end
  endfunction

  function int pending_flits();
    int n;
    n = 0;
    for (int p = 0; p < ori_pkg::NumPorts; p++)
    for (int v = 0; v < NumVc; v++)
    for (int o = 0; o < ori_pkg::NumPorts; o++) n += expq[p][v][o].size();
    return n;
  endfunction

  // Quiescence checks: nothing expected left, no output VC inside a packet, events matched.
  function void check_done(string where);
    event_t left  [$];
    bit     found;
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      for (int v = 0; v < NumVc; v++) begin
        for (int o = 0; o < ori_pkg::NumPorts; o++) begin
          if (expq[p][v][o].size() != 0) begin
            fail($sformatf(
                 "%s: %0d flits of input %0d VC %0d never left on output %0d (first %h)",
                 where,
                 expq[p][v][o].size(),
                 p,
                 v,
                 o,
                 expq[p][v][o][0].flit
                 ));
          end
        end
        if (lock[p][v] >= 0) fail($sformatf("%s: output %0d VC %0d inside a packet", where, p, v));
      end
    end
    left = obs_events;
    foreach (exp_events[i]) begin
      found = 1'b0;
      for (int j = 0; j < left.size(); j++) begin
        if (left[j].port == exp_events[i].port && left[j].pl == exp_events[i].pl &&
            left[j].evt == exp_events[i].evt) begin
          left.delete(j);
          found = 1'b1;
          matched_events++;
          break;
        end
      end
      if (!found) begin
        fail($sformatf(
             "%s: expected event not seen: port %0d %s %s vc %0d synd %h src %0d dst %0d",
             where,
             exp_events[i].port,
             exp_events[i].pl ? "pl" : "hdr",
             exp_events[i].evt.kind.name(),
             exp_events[i].evt.vc,
             exp_events[i].evt.syndrome,
             exp_events[i].evt.src,
             exp_events[i].evt.dst
             ));
      end
    end
    foreach (left[j]) begin
      fail($sformatf(
           "%s: unexpected event: port %0d %s %s vc %0d synd %h src %0d dst %0d",
           where,
           left[j].port,
           left[j].pl ? "pl" : "hdr",
           left[j].evt.kind.name(),
           left[j].evt.vc,
           left[j].evt.syndrome,
           left[j].evt.src,
           left[j].evt.dst
           ));
    end
    exp_events.delete();
    obs_events.delete();
  endfunction

endclass
