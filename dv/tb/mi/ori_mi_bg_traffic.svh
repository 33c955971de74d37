// ori_mi_bg_traffic: background traffic of the MI network bench: at every background endpoint
// an ori_ni_source and an ori_ni_sink (dv/agents/ni). While enabled, each source starts a
// packet with probability rate_pct per cycle, of 1 to 5 random flits on a random class, toward
// a random other background endpoint (routes list the pairs when set). Every packet must
// arrive intact, in order per (source, destination, class); latency is from creation to the
// tail's ejection. Counters: sent, received, the largest latency, and per window the packets
// received (progress() between two calls). Packets never reach the MI or an emulator.
class ori_mi_bg_traffic;

  ori_pkg::cfg_t cfg;
  ori_ni_source  src[int];
  ori_ni_sink    snk[int];
  int            nodes        [$];
  int            pairs_src    [$];  // when not empty: only these (source, destination) pairs
  int            pairs_dst    [$];
  bit            enable;
  int unsigned   rate_pct;
  int unsigned   n_sent;
  int unsigned   n_rcvd;
  int unsigned   n_rcvd_mark;
  int unsigned   max_lat;
  int unsigned   errors;
  int unsigned   cycle;
  ori_ni_packet  exp_q[string]                                                               [$];

  function new(ori_pkg::cfg_t cfg);
    this.cfg = cfg;
    enable   = 1'b0;
    rate_pct = 10;
    errors   = 0;
    clear();
  endfunction

  function void add(virtual ori_ni_if vif, int node);
    src[node] = new($sformatf("bg_src%0d", node), vif);
    snk[node] = new($sformatf("bg_snk%0d", node), vif, node);
    nodes.push_back(node);
  endfunction

  function void clear();
    n_sent      = 0;
    n_rcvd      = 0;
    n_rcvd_mark = 0;
    max_lat     = 0;
    exp_q.delete();
    foreach (src[n]) src[n].flush();
    foreach (snk[n]) snk[n].pkt_q.delete();
  endfunction

  function bit idle();
    foreach (src[n]) if (!src[n].idle()) return 1'b0;
    return n_rcvd == n_sent;
  endfunction

  function string key(int s, int d, int c);
    return $sformatf("%0d_%0d_%0d", s, d, c);
  endfunction

  // Packets received since the previous call.
  function int unsigned progress();
    int unsigned n;
    n           = n_rcvd - n_rcvd_mark;
    n_rcvd_mark = n_rcvd;
    return n;
  endfunction

  function void fail(string msg);
    $error("bg traffic: %s", msg);
    errors++;
  endfunction

  task start();
    if (nodes.size() < 2) return;
    foreach (src[n]) begin
      automatic int k = n;
      fork
        src[k].run();
        snk[k].run();
      join_none
    end
    fork
      gen_loop();
    join_none
  endtask

  function void send_one(int s, int d);
    ori_ni_packet p;
    p = new(
        n_sent,
        s,
        d,
        $urandom_range(
            ori_pkg::NumClasses - 1
        ),
        $urandom_range(
            5, 1
        ),
        cfg.flit_data_w,
        cycle
    );
    src[s].send(p);
    exp_q[key(s, d, p.cls)].push_back(p);
    n_sent++;
  endfunction

  task gen_loop();
    virtual ori_ni_if vif;
    vif = src[nodes[0]].vif;
    forever begin
      @(posedge vif.clk_i);
      cycle = vif.cycle;
      foreach (snk[n]) while (snk[n].pkt_q.size() > 0) check(snk[n].pkt_q.pop_front());
      if (!vif.rst_ni || !enable) continue;
      if (pairs_src.size() > 0) begin
        foreach (pairs_src[i]) begin
          if ($urandom_range(99) < rate_pct) send_one(pairs_src[i], pairs_dst[i]);
        end
      end else begin
        foreach (nodes[i]) begin
          int d;
          if ($urandom_range(99) >= rate_pct) continue;
          do d = nodes[$urandom_range(nodes.size()-1)]; while (d == nodes[i]);
          send_one(nodes[i], d);
        end
      end
    end
  endtask

  function void check(ori_ni_packet p);
    ori_ni_packet e;
    string        k;
    string        msg;
    k = key(int'(p.src), int'(p.dst), int'(p.cls));
    if (!exp_q.exists(k) || exp_q[k].size() == 0) begin
      fail($sformatf("unexpected %s", p.sprint()));
      return;
    end
    e = exp_q[k].pop_front();
    if (!e.compare(p, msg)) fail($sformatf("%s: %s", e.sprint(), msg));
    n_rcvd++;
    if (p.t_tail_ej - e.t_create > max_lat) max_lat = p.t_tail_ej - e.t_create;
  endfunction

endclass
