// ori_top_cov: functional coverage of the top-level tests (Verilator --coverage-user, plain
// crosses). Cover points:
//   route      source MI x destination SI of every completed transaction that reached an SI;
//   shape      burst length x size x type x strobe kind of every legal completed burst;
//   resp       direction x response code (OKAY, SLVERR, DECERR) of every completed
//              transaction, per beat for reads;
//   occupancy  fill level 0 .. depth of every router input VC buffer (router x input port x
//              VC x level), from the monitor bound into each buffer;
//   err_class  error class (header corrected, header uncorrectable, payload corrected,
//              payload uncorrectable, route, NI event, and the AXI5 classes WDATACHK,
//              RDATACHK and address check) x log port (0 .. 4 router input, 5 NI) x VC,
//              sampled from every injection that fired (at the port that receives the flit),
//              every route-table parity error the test provoked and every AXI5 error capture
//              the error scoreboard matched to a prediction (log port 5, VC 0);
//   irq        interrupts taken by the interrupt agent: error, timeout;
//   w_ahead    W heads that reached an SI before the AW of the same write (counted from the
//              ejection links: a W head of a source with no unmatched AW head before it);
//   to_late    an MI timeout pulse within 3 NoC cycles of a VC0 head arriving at that MI.
// Besides the covergroups it counts the bins hit itself and prints them (COVERAGE lines),
// since Verilator's get_coverage() returns 0; no threshold is applied in this release.
class ori_top_cov;

  // Sampled values
  int unsigned mi;
  int unsigned si;
  int unsigned len;
  int unsigned size;
  int unsigned burst;
  int unsigned strb_kind;  // 0 full strobes, 1 partial strobes, 2 read
  int unsigned dir;  // 0 write, 1 read
  int unsigned resp_kind;  // 0 OKAY, 1 SLVERR, 2 DECERR
  int unsigned occ_router;
  int unsigned occ_port;
  int unsigned occ_vc;
  int unsigned occ_level;
  int unsigned ec_class;
  int unsigned ec_port;
  int unsigned ec_vc;
  int unsigned irq_kind;
  // Own bin counts
  int unsigned route_hits[MaxPorts][MaxPorts];
  int unsigned resp_hits[2][3];
  int unsigned shape_hits[bit [15:0]];
  int unsigned occ_hits[bit [15:0]];
  int unsigned occ_bins;  // bins of the fabric: present input ports x VCs x (depth + 1)
  int unsigned occ_last[bit [15:0]];  // current level per {router, port, VC}
  int unsigned ec_hits[9][6][3];
  int unsigned irq_hits[2];
  int unsigned w_ahead_hits;
  int unsigned to_late_hits;
  // Probe state: AW heads and W heads seen per (SI endpoint, source), MI timeout and VC0 head
  // cycles per endpoint, with their counts, and the cycle of the last head injected and the
  // heads injected per (endpoint, VC); cycles count from the end of the NoC reset
  int unsigned aw_heads[int][int];
  int unsigned w_heads[int][int];
  int unsigned last_timeout[int];
  int unsigned last_vc0_head[int];
  int unsigned n_timeout_pulses[int];
  int unsigned n_vc0_heads[int];
  int unsigned last_inj_head[int][int];
  int unsigned n_inj_heads[int][int];
  bit is_si_ep[int];

  covergroup cg_route;
    cp_mi: coverpoint mi {bins mi[] = {[0 : 7]};}
    cp_si: coverpoint si {bins si[] = {[0 : 7]};}
    x_route: cross cp_mi, cp_si;
  endgroup

  covergroup cg_burst;
    cp_len: coverpoint len {
      bins beats_1 = {0};
      bins beats_2 = {1};
      bins beats_3_4 = {[2 : 3]};
      bins beats_5_8 = {[4 : 7]};
      bins beats_9_15 = {[8 : 14]};
      bins beats_16 = {15};
    }
    cp_size: coverpoint size {bins size[] = {[0 : 3]};}
    cp_burst: coverpoint burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_strb: coverpoint strb_kind {bins full = {0}; bins partial = {1}; bins read = {2};}
    x_shape: cross cp_len, cp_size, cp_burst, cp_strb;
  endgroup

  covergroup cg_resp;
    cp_dir: coverpoint dir {bins write = {0}; bins read = {1};}
    cp_resp: coverpoint resp_kind {bins okay = {0}; bins slverr = {1}; bins decerr = {2};}
    x_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_occ;
    cp_router: coverpoint occ_router {bins r[] = {[0 : 15]};}
    cp_port: coverpoint occ_port {bins p[] = {[0 : 4]};}
    cp_vc: coverpoint occ_vc {bins vc[] = {[0 : 2]};}
    cp_level: coverpoint occ_level {bins l[] = {[0 : 6]};}
    x_occ: cross cp_router, cp_port, cp_vc, cp_level;
  endgroup

  covergroup cg_err_class;
    cp_class: coverpoint ec_class {
      bins hdr_corr = {0};
      bins hdr_uncorr = {1};
      bins pl_corr = {2};
      bins pl_uncorr = {3};
      bins route = {4};
      bins ni_evt = {5};
      bins wdatachk = {6};
      bins rdatachk = {7};
      bins addrchk = {8};
    }
    cp_port: coverpoint ec_port {bins p[] = {[0 : 5]};}
    cp_vc: coverpoint ec_vc {bins vc[] = {[0 : 2]};}
    x_err: cross cp_class, cp_port, cp_vc;
  endgroup

  covergroup cg_irq;
    cp_kind: coverpoint irq_kind {bins error = {0}; bins timeout = {1};}
  endgroup

  function new();
    cg_route     = new();
    cg_burst     = new();
    cg_resp      = new();
    cg_occ       = new();
    cg_err_class = new();
    cg_irq       = new();
    occ_bins     = 0;
  endfunction

  // A completed transaction: route when it reached an SI, shape when it was legal, response
  // code of the B or of every R beat.
  function void sample_txn(int unsigned mi, int si, ori_axi_item it, bit [1:0] resp, bit partial);
    this.mi = mi;
    dir     = it.is_write ? 0 : 1;
    if (it.resp.size() == 0) sample_resp(resp);
    foreach (it.resp[k]) sample_resp(it.resp[k]);
    if (si >= 0) begin
      this.si = si;
      cg_route.sample();
      route_hits[mi][si]++;
    end
    if (resp == ori_pkg::AxiRespSlverr && si < 0) return;
    len       = it.len;
    size      = it.size;
    burst     = it.burst;
    strb_kind = !it.is_write ? 2 : partial ? 1 : 0;
    cg_burst.sample();
    shape_hits[{len_bin(len), size[2:0], burst[1:0], strb_kind[1:0]}]++;
  endfunction

  // Length bin of the shape cover point: 1, 2, 3-4, 5-8, 9-15, 16 beats.
  static function bit [3:0] len_bin(int unsigned len);
    if (len == 0) return 0;
    if (len == 1) return 1;
    if (len <= 3) return 2;
    if (len <= 7) return 3;
    if (len <= 14) return 4;
    return 5;
  endfunction

  function void sample_resp(bit [1:0] resp);
    resp_kind = (resp == ori_pkg::AxiRespSlverr) ? 1 : (resp == ori_pkg::AxiRespDecerr) ? 2 : 0;
    cg_resp.sample();
    resp_hits[dir][resp_kind]++;
  endfunction

  // Fill level of a router input VC buffer (bound monitor).
  function void sample_occ(int router, int port, int vc, int level, int depth);
    occ_router = router;
    occ_port   = port;
    occ_vc     = vc;
    occ_level  = level;
    cg_occ.sample();
    occ_hits[{router[5:0], port[2:0], vc[1:0], level[4:0]}]++;
    occ_last[{router[7:0], port[3:0], vc[3:0]}] = level;
  endfunction

  // Error class at a receiving log port and VC.
  function void sample_err(int unsigned cls, int unsigned port, int unsigned vc);
    ec_class = cls;
    ec_port  = port;
    ec_vc    = vc;
    cg_err_class.sample();
    ec_hits[cls][port][vc]++;
  endfunction

  // Current fill level of a router input VC buffer (0 before its first change).
  function int unsigned level(int unsigned router, int unsigned port, int unsigned vc);
    bit [15:0] key;
    key = {router[7:0], port[3:0], vc[3:0]};
    return occ_last.exists(key) ? occ_last[key] : 0;
  endfunction

  function void sample_irq(int unsigned kind);
    irq_kind = kind;
    cg_irq.sample();
    irq_hits[kind]++;
  endfunction

  // Probe: an MI timeout pulse at endpoint e.
  function void on_timeout(int e, int unsigned cycle);
    last_timeout[e]     = cycle;
    n_timeout_pulses[e] = n_timeout_pulses.exists(e) ? n_timeout_pulses[e] + 1 : 1;
    if (last_vc0_head.exists(e) && cycle - last_vc0_head[e] <= 3) to_late_hits++;
  endfunction

  // Probe: a head flit arrives at endpoint e on VC vc from router src (type bit of the
  // payload: 0 AW, 1 AR on VC2).
  function void on_ej_head(int e, int vc, int src, bit typ, int unsigned cycle);
    if (vc == 0) begin
      last_vc0_head[e] = cycle;
      n_vc0_heads[e]   = n_vc0_heads.exists(e) ? n_vc0_heads[e] + 1 : 1;
      if (last_timeout.exists(e) && cycle - last_timeout[e] <= 3) to_late_hits++;
    end
    if (!is_si_ep.exists(e) || !is_si_ep[e]) return;
    if (!aw_heads.exists(e) || !aw_heads[e].exists(src)) begin
      aw_heads[e][src] = 0;
      w_heads[e][src]  = 0;
    end
    if (vc == 2 && !typ) aw_heads[e][src]++;
    if (vc == 1) begin
      if (w_heads[e][src] >= aw_heads[e][src]) w_ahead_hits++;
      w_heads[e][src]++;
    end
  endfunction

  // Probe: an SI sub_timeout pulse at endpoint e (its subordinate found hung, the SI fences);
  // printed, as it decides every later answer of that SI.
  function void on_sub_timeout(int e, int unsigned cycle);
    $display("%0t PROBE sub_timeout at endpoint %0d in NoC cycle %0d", $time, e, cycle);
  endfunction

  // Probe: a head flit leaves endpoint e on VC vc.
  function void on_inj_head(int e, int vc, int unsigned cycle);
    last_inj_head[e][vc] = cycle;
    if (!n_inj_heads.exists(e) || !n_inj_heads[e].exists(vc)) n_inj_heads[e][vc] = 0;
    n_inj_heads[e][vc]++;
  endfunction

  static function string class_name(int unsigned c);
    case (c)
      0:       return "hdr_corr";
      1:       return "hdr_uncorr";
      2:       return "pl_corr";
      3:       return "pl_uncorr";
      4:       return "route";
      5:       return "ni_evt";
      6:       return "wdatachk";
      7:       return "rdatachk";
      default: return "addrchk";
    endcase
  endfunction

  function void report(ori_top_cfg cfg);
    int unsigned routes;
    int unsigned ec;
    routes = 0;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      for (int unsigned s = 0; s < cfg.num_si; s++) if (route_hits[m][s] > 0) routes++;
    end
    ec = 0;
    foreach (ec_hits[c, p, v]) if (ec_hits[c][p][v] > 0) ec++;
    $display("COVERAGE route %0d of %0d MI x SI pairs", routes, cfg.num_mi * cfg.num_si);
    $display("COVERAGE shape %0d of %0d length x size x type x strobe bins", shape_hits.size(),
             6 * 4 * 3 * 3);
    $display("COVERAGE resp W: OKAY %0d SLVERR %0d DECERR %0d; R beats: OKAY %0d SLVERR %0d %s%0d",
             resp_hits[0][0], resp_hits[0][1], resp_hits[0][2], resp_hits[1][0], resp_hits[1][1],
             "DECERR ", resp_hits[1][2]);
    $display("COVERAGE occupancy %0d of %0d router input port x VC x level bins", occ_hits.size(),
             cfg.occ_bins());
    $display("COVERAGE err_class %0d bins (class x log port x VC) hit:", ec);
    foreach (ec_hits[c, p, v]) begin
      if (ec_hits[c][p][v] > 0) begin
        $display("COVERAGE   err_class %s port %0d vc %0d: %0d", class_name(c), p, v,
                 ec_hits[c][p][v]);
      end
    end
    $display("COVERAGE irq error %0d timeout %0d", irq_hits[0], irq_hits[1]);
    $display("COVERAGE w_ahead %0d W heads before their AW; to_late %0d %s", w_ahead_hits,
             to_late_hits, "timeouts within 3 cycles of a response arrival");
  endfunction

endclass
