// ori_top_err_sb: the error side of the end-to-end scoreboard. From every injection it
// predicts (ori_top_inj) what the error logs must hold and which transactions may end in
// error (receiving site and syndrome from the model, cross-checked with the bench's own
// topology walk and SECDED code):
//   - counts: each fired injection adds one to ERR_CNT(receiving router, log port, class);
//     at the end the driver reads every counter of every present port and each must equal
//     the prediction (injected = corrected + uncorrectable per router and port);
//   - captures: corrected errors never capture; an uncorrectable one captures at its
//     receiving node with its port, VC, the predicted syndrome and a (SrcID, DestID) whose
//     packets of that VC cross the link (for a header error the IDs may be those received,
//     with the mask applied); NI events capture as kind 7 only after an uncorrectable
//     injection, a route error or a timeout the test provoked; a record with overflow set and
//     neither capture nor timeout is accepted only where the node's previous record held a
//     capture (an event that would have captured arrived between the service's ERR_STATUS
//     read and its write-back, which releases the capture and leaves overflow: reliability
//     specification, "Error log node"; driver document, "Limits"), after a provoked error;
//   - transactions: the main scoreboard asks claim() for every transaction that ended with
//     SLVERR where the model predicted OKAY. Such a transaction may be explained by an
//     uncorrectable injection made before its response, on a link its packets cross (request
//     and W from MI to SI, B and R back); each injection explains at most one transaction.
//     Several injections may be open on one pair's paths at once, so which one caused a
//     given response is not known: the attribution is a matching between transactions and
//     injections. A transaction is accepted when the matching can grow by it (an augmenting
//     path: transactions already accepted may move to another injection that explains them
//     too); one that cannot is an unexplained error. At the end the matching is built again
//     over the fired injections alone: every accepted transaction and every fired
//     uncorrectable injection must be matched (one transaction each), and single-bit
//     injections explain none.
// Route-table parity errors and timeouts that a test provokes are announced with
// expect_route() and expect_timeouts().
// AXI5 (architecture, "AXI5 poison and data check"): the main scoreboard announces every
// data-check and address-check error event the model predicts for an injection of the AXI
// agents (expect_axi5: the NI's router and the class; data_chk is one event per beat at the
// MI for WDATACHK, at the SI for RDATACHK, addr_chk one per request at the MI: AXI network
// interface and SI documents, "AXI5 poison and data check"), and the poison_rsp events that a
// poisoned beat adds (expect_poison_rsp: one per packet, so between one per transaction and
// one per poisoned beat). At the end the data_chk and addr_chk counters (NI_EVT_CNT 8 and 9,
// through the driver) of every node with an endpoint must equal the predictions, and, with
// check_poison_rsp (a test without other poison_rsp sources), poison_rsp must lie in its
// predicted range at every such node. An NI capture whose bits are AXI5 events or poison_rsp
// is accepted only at a node where such an event is predicted.
// With the link layer with retry (cfg.link_retry; link document) an uncorrectable flit
// injection at the output link register (site 0) is replayed instead: it adds no ERR_CNT
// count, no capture and no affected transaction; one at the site before the replay buffer
// (site 1, ori_top_inj.pre) enters the link damaged and is predicted as without the link layer
// (count, capture, one affected transaction at the receiving port), and the model's link pair
// predicts that it adds nothing to the link counters (link document, "Errors that enter the
// link"); and a control-wire injection of the link-layer log (make_link) adds
// link-layer events. What each fired injection adds to the link counters (LINK_CNT of the
// receiving and the sending node) is the reference model's (ori_top_link_pred: the model's
// link pair runs the same injection in isolation); at the end every link counter of every
// present port is read through the driver and must equal the sum of the predictions, except
// replayed flits, which depend on what else the link carried when the replay started and
// must lie between the predicted replays started and LinkReplayDepth (4) times that number.
// LINK_FAILED must read zero except at a link announced with expect_stuck(). A link-log record
// of the interrupt service is accepted at a node where a fired injection (or the announced
// stuck link) reports link-layer events, with the failed bit only at the stuck link's node,
// and its capture (kind, log port, sequence numbers) must be one that such an injection
// predicts there.
class ori_top_err_sb;

  localparam int unsigned LinkReplayDepth = 4;

  ori_top_cfg       cfg;
  ori_top_cov       cov;
  ori_top_drv       drv;
  ori_top_inj       inj                                                                     [$];
  int unsigned      exp_cnt[int][int][int];  // [router][log port][class]
  int unsigned      errors;
  int unsigned      n_records;
  int unsigned      n_claims;
  int unsigned      n_timeout_flags;
  int unsigned      route_router;  // expected route error: router, input port, VC, src, dst
  int unsigned      route_port;
  int unsigned      route_vc;
  int unsigned      route_src;
  int unsigned      route_dst;
  int unsigned      route_expected;
  int unsigned      route_seen;
  bit               timeouts_expected;
  ori_top_err_rec   recs                                                                    [$];
  bit               cap_read[int];  // [router]: the node's last record held a capture
  // Transactions accepted by claim(): routers of the pair, direction, time, description, and
  // the injection matched to each (index into inj, -1 none)
  int unsigned      tx_mi                                                                   [$];
  int unsigned      tx_si                                                                   [$];
  bit               tx_write                                                                [$];
  time              tx_time                                                                 [$];
  string            tx_what                                                                 [$];
  int               tx_match                                                                [$];
  int unsigned      n_ovf_only;  // records with overflow alone, after a released capture
  // Link layer
  ori_top_link_pred pred;
  int unsigned      exp_link[int][int][int];  // [router][log port][LINK_CNT kind 0..5]
  int unsigned      n_link_records;
  int unsigned      n_link_fired;
  bit               stuck_set;
  int unsigned      stuck_router;  // sender of the stuck link: its node and log port
  int unsigned      stuck_port;
  int unsigned      n_stuck_records;

  // AXI5 error classes: index into exp_axi5 and n_axi5_caps
  localparam int Axi5WdataChk = 0;
  localparam int Axi5RdataChk = 1;
  localparam int Axi5AddrChk = 2;
  localparam int unsigned EvtPoisonRsp = 1;  // ni_evt_t bits as counted in NI_EVT_CNT
  localparam int unsigned EvtDataChk = 8;
  localparam int unsigned EvtAddrChk = 9;
  int unsigned exp_axi5[int][int];  // [router][class] events predicted
  int unsigned n_axi5_caps[3];  // captures matched, per class
  int unsigned prsp_min[int];  // [router] poison_rsp events predicted, at least
  int unsigned prsp_max[int];  // and at most
  bit check_poison_rsp;

  function new(ori_top_cfg cfg, ori_top_cov cov, ori_top_drv drv);
    this.cfg          = cfg;
    this.cov          = cov;
    this.drv          = drv;
    errors            = 0;
    n_records         = 0;
    n_claims          = 0;
    n_timeout_flags   = 0;
    route_expected    = 0;
    route_seen        = 0;
    timeouts_expected = 1'b0;
    n_ovf_only        = 0;
    n_link_records    = 0;
    n_link_fired      = 0;
    stuck_set         = 1'b0;
    n_stuck_records   = 0;
    pred              = new(cfg.model_cfg, int'(cfg.vc_depth), int'(cfg.link_cred_w));
    n_axi5_caps       = '{0, 0, 0};
    check_poison_rsp  = 1'b0;
  endfunction

  static function string axi5_name(int k);
    case (k)
      Axi5WdataChk: return "WDATACHK";
      Axi5RdataChk: return "RDATACHK";
      default:      return "address check";
    endcase
  endfunction

  // n error events of AXI5 class k predicted at the NI of router.
  function void expect_axi5(int unsigned router, int k, int unsigned n);
    int unsigned v;
    v = (exp_axi5.exists(router) && exp_axi5[router].exists(k)) ? exp_axi5[router][k] : 0;
    exp_axi5[router][k] = v + n;
  endfunction

  function bit axi5_expected(int unsigned router, int k);
    return exp_axi5.exists(router) && exp_axi5[router].exists(k) && exp_axi5[router][k] > 0;
  endfunction

  function int unsigned axi5_count(int unsigned router, int k);
    return axi5_expected(router, k) ? exp_axi5[router][k] : 0;
  endfunction

  // Some AXI5 event (data_chk, addr_chk or poison_rsp of a poisoned beat) is predicted at router.
  function bit axi5_at(int unsigned router);
    return prsp_min.exists(router) || axi5_expected(router, Axi5WdataChk) ||
        axi5_expected(router, Axi5RdataChk) || axi5_expected(router, Axi5AddrChk);
  endfunction

  // A transaction with n_beats poisoned beats adds poison_rsp at the NI of router: one per
  // packet with a poisoned beat.
  function void expect_poison_rsp(int unsigned router, int unsigned n_beats);
    if (!prsp_min.exists(router)) begin
      prsp_min[router] = 0;
      prsp_max[router] = 0;
    end
    prsp_min[router] += 1;
    prsp_max[router] += n_beats;
  endfunction

  // An NI capture that AXI5 predictions explain: its bits are poison_rsp, data_chk or addr_chk,
  // each predicted at its node. Samples the error-class coverage and counts the captures.
  function bit axi5_capture(ori_top_err_rec rec);
    bit [9:0] allowed;
    bit       data_mi;
    allowed = '0;
    if (prsp_min.exists(rec.router)) allowed[EvtPoisonRsp] = 1'b1;
    if (axi5_expected(rec.router, Axi5WdataChk) || axi5_expected(rec.router, Axi5RdataChk))
      allowed[EvtDataChk] = 1'b1;
    if (axi5_expected(rec.router, Axi5AddrChk)) allowed[EvtAddrChk] = 1'b1;
    if (rec.ni == '0 || (rec.ni & ~allowed) != '0) return 1'b0;
    data_mi = cfg.mi_of_router(rec.router) >= 0;
    if (rec.ni[EvtDataChk]) begin
      n_axi5_caps[data_mi?Axi5WdataChk : Axi5RdataChk]++;
      cov.sample_err(data_mi ? 6 : 7, 5, 0);
    end
    if (rec.ni[EvtAddrChk]) begin
      n_axi5_caps[Axi5AddrChk]++;
      cov.sample_err(8, 5, 0);
    end
    return 1'b1;
  endfunction

  // End of test: data_chk and addr_chk at every node with an endpoint, poison_rsp where checked.
  task axi5_final_check();
    int          v;
    int unsigned n;
    n = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      if (cfg.ep_kind[r] == 0) continue;
      drv.ni_evt_count(r, EvtDataChk, v);
      if (v != int'(axi5_count(r, Axi5WdataChk) + axi5_count(r, Axi5RdataChk))) begin
        fail($sformatf(
             "NI_EVT_CNT data_chk router %0d reads %0d, %0d predicted",
             r,
             v,
             axi5_count(
                 r, Axi5WdataChk
             ) + axi5_count(
                 r, Axi5RdataChk
             )
             ));
      end
      n += v;
      drv.ni_evt_count(r, EvtAddrChk, v);
      if (v != int'(axi5_count(r, Axi5AddrChk))) begin
        fail($sformatf(
             "NI_EVT_CNT addr_chk router %0d reads %0d, %0d predicted",
             r,
             v,
             axi5_count(
                 r, Axi5AddrChk
             )
             ));
      end
      n += v;
      if (!check_poison_rsp) continue;
      drv.ni_evt_count(r, EvtPoisonRsp, v);
      if (prsp_min.exists(r) ? (v < int'(prsp_min[r]) || v > int'(prsp_max[r])) : v != 0) begin
        fail($sformatf(
             "NI_EVT_CNT poison_rsp router %0d reads %0d, predicted %0d .. %0d",
             r,
             v,
             prsp_min.exists(
                 r
             ) ? prsp_min[r] : 0,
             prsp_min.exists(
                 r
             ) ? prsp_max[r] : 0
             ));
      end
    end
    $display("ERRSB AXI5: %0d %s; captures %s%0d %s%0d %s%0d", n,
             "data_chk and addr_chk events counted as predicted", "WDATACHK ",
             n_axi5_caps[Axi5WdataChk], "RDATACHK ", n_axi5_caps[Axi5RdataChk], "address check ",
             n_axi5_caps[Axi5AddrChk]);
  endtask

  function void fail(string msg);
    $error("error scoreboard: %s", msg);
    errors++;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Topology from the model
  // ------------------------------------------------------------------------------------------
  // Port of router n that faces router r; -1 when none.
  function int facing(int unsigned n, int unsigned r);
    for (int q = 1; q < 5; q++) if (ori_model_neighbor(cfg.model_cfg, n, q) == int'(r)) return q;
    return -1;
  endfunction

  // Where a flit sent on (router, port) is checked: router output 1..4 at the neighbour's
  // facing input port, router output 0 (Local) at the NI flit port (log port 5), the NI
  // injection port (5) at the router's Local input.
  function void link_rx(int unsigned router, int unsigned port, output int unsigned rx_router,
                        output int unsigned rx_port);
    int n;
    if (port == 5) begin
      rx_router = router;
      rx_port   = 0;
    end else if (port == 0) begin
      rx_router = router;
      rx_port   = 5;
    end else begin
      n         = ori_model_neighbor(cfg.model_cfg, router, port);
      rx_router = int'(n);
      rx_port   = facing(n, router);
    end
  endfunction

  // The sender of the link that input port rx_port of rx_router receives (log port 5: the NI
  // ejection side, whose sender is the router's Local output 0; input 0: the NI injection
  // port, log port 5 of the same node).
  function void link_tx(int unsigned rx_router, int unsigned rx_port, output int unsigned tx_router,
                        output int unsigned tx_port);
    int n;
    if (rx_port == 5) begin
      tx_router = rx_router;
      tx_port   = 0;
    end else if (rx_port == 0) begin
      tx_router = rx_router;
      tx_port   = 5;
    end else begin
      n         = ori_model_neighbor(cfg.model_cfg, rx_router, rx_port);
      tx_router = int'(n);
      tx_port   = facing(n, rx_router);
    end
  endfunction

  // The link (router, port) is present: an endpoint for 0 and 5, a neighbour for 1..4.
  function bit link_present(int unsigned router, int unsigned port);
    if (port == 0 || port == 5) return cfg.ep_kind[router] != 0;
    return ori_model_neighbor(cfg.model_cfg, router, port) >= 0;
  endfunction

  // A packet from src to dst crosses (router, port) on the model's route.
  function bit path_uses(int unsigned src, int unsigned dst, int unsigned router,
                         int unsigned port);
    int r;
    int in_port;
    int out;
    int n;
    if (port == 5) return src == router;
    r       = int'(src);
    in_port = 0;
    for (int hop = 0; hop < 32; hop++) begin
      out = ori_model_route(cfg.model_cfg, r, in_port, dst);
      if (out < 0) return 1'b0;
      if (r == int'(router) && out == int'(port)) return 1'b1;
      if (out == 0) return 1'b0;
      n       = ori_model_neighbor(cfg.model_cfg, r, out);
      in_port = facing(n, r);
      r       = n;
    end
    return 1'b0;
  endfunction

  // Syndrome of an error pattern: the XOR of the parity-check columns of its bits.
  function int unsigned mask_syndrome(bit [127:0] mask, int unsigned k, int unsigned n);
    int unsigned s;
    s = 0;
    for (int unsigned b = 0; b < n; b++) if (mask[b]) s ^= ori_tb_flit_pkg::secded_col(k, b);
    return s;
  endfunction

  // Number of (MI, SI) pairs whose packets of VC vc cross (router, port).
  function int unsigned n_pairs(int unsigned router, int unsigned port, int unsigned vc);
    int unsigned n;
    n = 0;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      for (int unsigned s = 0; s < cfg.num_si; s++) begin
        if (vc == 0 ? path_uses(
                cfg.si_router[s], cfg.mi_router[m], router, port
            ) : path_uses(
                cfg.mi_router[m], cfg.si_router[s], router, port
            ))
          n++;
      end
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Injections
  // ------------------------------------------------------------------------------------------
  // A new injection with its prediction (not armed yet).
  // pre: at the site before the replay buffer (INJ_CTRL[4]).
  function ori_top_inj make(int unsigned router, int unsigned port, int unsigned vc, bit hdr,
                            bit dbl, bit [127:0] mask, bit pre = 1'b0);
    ori_top_inj  x;
    int unsigned rx_r;
    int unsigned rx_p;
    int unsigned k;
    int unsigned syn;
    x          = new();
    x.id       = inj.size();
    x.router   = router;
    x.port     = port;
    x.vc       = vc;
    x.hdr      = hdr;
    x.dbl      = dbl;
    x.hdr_mask = hdr ? mask[31:0] : '0;
    x.pl_mask  = hdr ? '0 : mask;
    x.t_made   = $time;
    // Where the flit is checked and its syndrome: the model (ori_model_err_site,
    // ori_model_secded_syndrome), cross-checked with the bench's own topology walk and
    // SECDED code.
    link_rx(router, port, rx_r, rx_p);
    x.rx_router = ori_model_err_site(cfg.model_cfg, router, port, 0);
    x.rx_port   = ori_model_err_site(cfg.model_cfg, router, port, 1);
    if (x.rx_router != rx_r || x.rx_port != rx_p) begin
      fail($sformatf(
           "site of router %0d port %0d: model %0d/%0d, bench %0d/%0d",
           router,
           port,
           x.rx_router,
           x.rx_port,
           rx_r,
           rx_p
           ));
    end
    k = hdr ? cfg.flit.hdr_w : cfg.flit.data_w;
    x.syndrome = ori_model_secded_syndrome(k, int'(mask[31:0]), int'(mask[63:32]),
                                           int'(mask[95:64]), int'(mask[127:96]));
    syn = hdr ? mask_syndrome(mask, cfg.flit.hdr_w, cfg.flit.hdr_cw_w) :
        mask_syndrome(mask, cfg.flit.data_w, cfg.flit.pl_cw_w);
    if (x.syndrome != syn) begin
      fail($sformatf(
           "syndrome of mask 0x%0h (k %0d): model 0x%02h, bench 0x%02h", mask, k, x.syndrome, syn));
    end
    x.retry     = cfg.link_retry;
    x.pre       = pre;
    x.tx_router = router;
    x.tx_port   = port;
    x.link_kind = ori_top_inj::LinkNone;
    x.link_evt  = (cfg.link_retry && dbl && !pre) ? (hdr ? 3 : 4) : 0;
    for (int unsigned m = 0; m < cfg.num_mi; m++) begin
      for (int unsigned s = 0; s < cfg.num_si; s++) begin
        if (vc == 0) begin
          if (path_uses(cfg.si_router[s], cfg.mi_router[m], router, port))
            x.pairs.push_back({8'(cfg.si_router[s]), 8'(cfg.mi_router[m])});
        end else if (path_uses(cfg.mi_router[m], cfg.si_router[s], router, port)) begin
          x.pairs.push_back({8'(cfg.mi_router[m]), 8'(cfg.si_router[s])});
        end
      end
    end
    inj.push_back(x);
    return x;
  endfunction

  // A new control-wire injection of the link-layer log with its prediction (not armed yet):
  // kind LinkFwd at output port `port` of `router` (a link that carries flits), LinkBwd at
  // input port `port` (log port 5: the NI ejection side) of `router`. mask: the bits of the
  // codeword to flip (link document, "Link words").
  function ori_top_inj make_link(int unsigned router, int unsigned port, int unsigned kind,
                                 bit [31:0] mask);
    ori_top_inj x;
    x           = new();
    x.id        = inj.size();
    x.router    = router;
    x.port      = port;
    x.vc        = 3;
    x.retry     = 1'b1;
    x.link_kind = kind;
    x.link_mask = mask;
    if (kind == ori_top_inj::LinkFwd) begin
      x.tx_router = router;
      x.tx_port   = port;
      x.rx_router = ori_model_err_site(cfg.model_cfg, router, port, 0);
      x.rx_port   = ori_model_err_site(cfg.model_cfg, router, port, 1);
      x.link_evt  = 1;  // LinkErrCtrl at the receiver
    end else begin
      x.rx_router = router;
      x.rx_port   = port;
      link_tx(router, port, x.tx_router, x.tx_port);
      x.link_evt = 5;  // LinkErrBwd at the sender
    end
    inj.push_back(x);
    return x;
  endfunction

  // A random one-bit mask inside a codeword of n bits.
  function bit [31:0] rand_bit(int unsigned n);
    bit [31:0] m;
    m                      = '0;
    m[$urandom_range(n-1)] = 1'b1;
    return m;
  endfunction

  // The model's prediction of a fired injection on the link counters.
  function void predict_link(ori_top_inj x);
    int          kind;
    int unsigned rx;
    int unsigned rp;
    int unsigned tx;
    int unsigned tp;
    case (x.link_kind)
      ori_top_inj::LinkFwd: kind = ori_top_link_pred::KindFwd;
      ori_top_inj::LinkBwd: kind = ori_top_link_pred::KindBwd;
      default: begin
        if (x.pre) kind = x.hdr ? ori_top_link_pred::KindPreHdr : ori_top_link_pred::KindPrePl;
        else kind = x.hdr ? ori_top_link_pred::KindHdr : ori_top_link_pred::KindPl;
      end
    endcase
    pred.isolated(kind, x.link_kind != ori_top_inj::LinkNone ? x.link_mask : x.hdr_mask,
                  x.pl_mask[95:0]);
    rx = x.rx_router;
    rp = x.rx_port;
    tx = x.tx_router;
    tp = x.tx_port;
    for (int k = 1; k <= 4; k++) add_link(rx, rp, k - 1, pred.rx_evt[k]);
    add_link(tx, tp, 4, pred.tx_evt[5]);
    add_link(tx, tp, 5, pred.retries);
    if (pred.tx_evt[6] != 0) fail($sformatf("%s: the model predicts a link failure", x.sprint()));
    // The event the link document gives for the injection must be the model's.
    if (x.link_evt != 0 && (x.link_evt <= 4 ? pred.rx_evt[x.link_evt] : pred.tx_evt[x.link_evt])
        != 1) begin
      fail($sformatf("%s: model predicts %s", x.sprint(), pred.sprint()));
    end
    if (x.replays() != (pred.retries == 1)) begin
      fail($sformatf("%s: model predicts %s", x.sprint(), pred.sprint()));
    end
    // Before the replay buffer: the model's receiver must take an uncorrectable flit as an
    // error before the link (case 4b or 4e) and a single-bit one as a good flit, with no
    // link event at all.
    if (x.link_kind == ori_top_inj::LinkNone && x.pre &&
        (pred.acc_pre != (x.dbl ? 1 : 0) || pred.rx_evt[1] + pred.rx_evt[2] + pred.rx_evt[3] +
         pred.rx_evt[4] + pred.tx_evt[5] + pred.retries + pred.replayed != 0)) begin
      fail($sformatf("%s: model predicts %s", x.sprint(), pred.sprint()));
    end
  endfunction

  function void add_link(int unsigned r, int unsigned p, int unsigned k, int n);
    if (n == 0) return;
    if (!exp_link.exists(r) || !exp_link[r].exists(p) || !exp_link[r][p].exists(k)) begin
      exp_link[r][p][k] = 0;
    end
    exp_link[r][p][k] += n;
  endfunction

  // LINK_CLEAR of a node was written: its link counters restart from zero.
  function void link_cleared(int unsigned router);
    if (exp_link.exists(router)) exp_link.delete(router);
  endfunction

  // The stuck link of the stuck-link test: its sender's node and log port.
  function void expect_stuck(int unsigned tx_router, int unsigned tx_port);
    stuck_set    = 1'b1;
    stuck_router = tx_router;
    stuck_port   = tx_port;
  endfunction

  // A random one- or two-bit mask inside the codeword of n bits.
  function bit [127:0] rand_mask(int unsigned n, bit dbl);
    bit          [127:0] m;
    int unsigned         a;
    int unsigned         b;
    m    = '0;
    a    = $urandom_range(n - 1);
    m[a] = 1'b1;
    if (dbl) begin
      do b = $urandom_range(n - 1); while (b == a);
      m[b] = 1'b1;
    end
    return m;
  endfunction

  function void on_fire(ori_top_inj x, int unsigned cycle);
    int r;
    int p;
    int k;
    x.fired  = 1'b1;
    x.t_fire = cycle;
    if (cfg.link_retry) predict_link(x);
    if (x.link_kind != ori_top_inj::LinkNone) begin
      n_link_fired++;
      return;
    end
    if (x.poisons() == 0 && x.dbl) begin
      // Replayed by the link layer: no error-log count.
      cov.sample_err(x.cls(), x.rx_port, x.vc);
      return;
    end
    r = int'(x.rx_router);
    p = int'(x.rx_port);
    k = int'(x.cls());
    if (!exp_cnt.exists(r) || !exp_cnt[r].exists(p) || !exp_cnt[r][p].exists(k)) begin
      exp_cnt[r][p][k] = 0;
    end
    exp_cnt[r][p][k]++;
    cov.sample_err(x.cls(), x.rx_port, x.vc);
  endfunction

  function int unsigned n_uncorr_fired();
    int unsigned n;
    n = 0;
    foreach (inj[i]) if (inj[i].fired && inj[i].poisons()) n++;
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------------------------
  // Injection i can explain accepted transaction t: uncorrectable, made before t's response,
  // on a link of t's pair in its VC (VC2 both directions' requests, VC1 writes only, VC0 the
  // responses); with only_fired, fired (else fired or still armed, not disarmed unfired).
  function bit explains(int unsigned i, int unsigned t, bit only_fired);
    if (!inj[i].poisons() || inj[i].t_made > tx_time[t]) return 1'b0;
    if (only_fired ? !inj[i].fired : (inj[i].disarmed && !inj[i].fired)) return 1'b0;
    if (inj[i].vc == 2) return inj[i].has_pair(tx_mi[t], tx_si[t]);
    if (inj[i].vc == 1) return tx_write[t] && inj[i].has_pair(tx_mi[t], tx_si[t]);
    return inj[i].has_pair(tx_si[t], tx_mi[t]);
  endfunction

  // Augmenting path from transaction t (Kuhn's method): fired injections are tried first.
  function bit augment(int unsigned t, bit only_fired, ref bit seen[]);
    for (int pass = 0; pass < 2; pass++) begin
      foreach (inj[i]) begin
        if (seen[i] || (pass == 0) != inj[i].fired || !explains(i, t, only_fired)) continue;
        seen[i] = 1'b1;
        if (inj[i].match < 0 || augment(inj[i].match, only_fired, seen)) begin
          inj[i].match = int'(t);
          tx_match[t]  = int'(i);
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A transaction between the MI at mi_router and the SI at si_router ended in SLVERR where
  // OKAY was predicted: 1 when the matching can take it (it is then explained by an
  // injection), 0 when no attribution of the accepted transactions leaves one for it.
  function bit claim(int unsigned mi_router, int unsigned si_router, bit is_write,
                     string what = "");
    bit          seen[];
    int unsigned t;
    t = tx_mi.size();
    tx_mi.push_back(mi_router);
    tx_si.push_back(si_router);
    tx_write.push_back(is_write);
    tx_time.push_back($time);
    tx_what.push_back(what);
    tx_match.push_back(-1);
    seen = new[inj.size()];
    if (augment(t, 1'b0, seen)) begin
      n_claims++;
      return 1'b1;
    end
    void'(tx_mi.pop_back());
    void'(tx_si.pop_back());
    void'(tx_write.pop_back());
    void'(tx_time.pop_back());
    void'(tx_what.pop_back());
    void'(tx_match.pop_back());
    return 1'b0;
  endfunction

  // The matching built again over the fired injections alone (every firing is known now).
  function void rematch_fired();
    bit seen[];
    foreach (inj[i]) inj[i].match = -1;
    foreach (tx_match[t]) tx_match[t] = -1;
    foreach (tx_match[t]) begin
      seen = new[inj.size()];
      void'(augment(t, 1'b1, seen));
    end
    foreach (inj[i]) inj[i].claims = (inj[i].match >= 0) ? 1 : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Records of the interrupt service
  // ------------------------------------------------------------------------------------------
  function void expect_route(int unsigned router, int unsigned port, int unsigned vc,
                             int unsigned src, int unsigned dst);
    route_router = router;
    route_port   = port;
    route_vc     = vc;
    route_src    = src;
    route_dst    = dst;
    route_expected++;
  endfunction

  function void expect_timeouts();
    timeouts_expected = 1'b1;
  endfunction

  // Header IDs as received: the true IDs with the mask's bits in their fields applied.
  function bit hdr_ids_match(ori_top_inj x, ori_top_err_rec rec);
    ori_tb_flit_pkg::tb_hdr_t h;
    h = ori_tb_flit_pkg::hdr_unpack(cfg.flit, ori_tb_flit_pkg::cw_vec_t'(x.hdr_mask));
    foreach (x.pairs[i]) begin
      if ((x.pairs[i][15:8] ^ 8'(h.src)) == 8'(rec.src) &&
          (x.pairs[i][7:0] ^ 8'(h.dst)) == 8'(rec.dst)) begin
        return 1'b1;
      end
    end
    return x.has_pair(rec.src, rec.dst);
  endfunction

  // A record of the interrupt service or of an error-log read. The service writes back the
  // ERR_STATUS bits it read, so a capture it read is released; an event that would have
  // captured, arriving while that capture was held (after the read, before the write-back),
  // set overflow only, which the write-back leaves: the node's next record reads overflow
  // without a capture.
  function void on_records(ori_top_err_rec r[$]);
    bit found;
    bit released;
    foreach (r[i]) begin
      recs.push_back(r[i]);
      n_records++;
      released              = cap_read.exists(r[i].router) && cap_read[r[i].router];
      cap_read[r[i].router] = r[i].status[0];
      if (r[i].status[3]) n_timeout_flags++;
      if (r[i].status[4] || r[i].has_link) link_record(r[i]);
      if (!r[i].status[0]) begin
        if (r[i].status[3]) begin
          if (!timeouts_expected) fail($sformatf("unexpected timeout flag: %s", r[i].sprint()));
        end else if (r[i].status[4]) begin
          // A link-layer record alone: checked by link_record() above.
        end else if (!r[i].status[1] || !released) begin
          fail($sformatf("record without capture, timeout or link status: %s", r[i].sprint()));
        end else if (n_uncorr_fired() == 0 && route_expected == 0 && !timeouts_expected && !axi5_at(
                r[i].router
            )) begin
          fail($sformatf("overflow without a provoked error: %s", r[i].sprint()));
        end else begin
          n_ovf_only++;
        end
        continue;
      end
      case (r[i].kind)
        2, 4: begin
          found = 1'b0;
          foreach (inj[k]) begin
            if (found || !inj[k].poisons() || inj[k].rx_router != r[i].router ||
                inj[k].rx_port != r[i].port || inj[k].vc != r[i].vc ||
                inj[k].hdr != (r[i].kind == 2) || inj[k].syndrome != r[i].syndrome)
              continue;
            if (inj[k].hdr ? !hdr_ids_match(inj[k], r[i]) : !inj[k].has_pair(r[i].src, r[i].dst))
              continue;
            inj[k].captured = 1'b1;
            found           = 1'b1;
          end
          if (!found) fail($sformatf("capture matches no injection: %s", r[i].sprint()));
        end
        5: begin
          route_seen++;
          if (route_expected == 0 || r[i].router != route_router || r[i].port != route_port ||
              r[i].vc != route_vc || r[i].src != route_src || r[i].dst != route_dst) begin
            fail($sformatf(
                 "route capture %s, expected router %0d port %0d vc %0d src %0d dst %0d",
                 r[i].sprint(),
                 route_router,
                 route_port,
                 route_vc,
                 route_src,
                 route_dst
                 ));
          end else begin
            cov.sample_err(4, r[i].port, r[i].vc);
          end
        end
        7: begin
          if (axi5_capture(r[i])) continue;
          if (n_uncorr_fired() == 0 && route_expected == 0 && !timeouts_expected) begin
            fail($sformatf("NI event captured without a provoked error: %s", r[i].sprint()));
          end
          if ((r[i].ni & 10'h00C) != 0) begin
            fail($sformatf("capture of a decerr or proto_err event: %s", r[i].sprint()));
          end
          cov.sample_err(5, 5, 0);
        end
        default: fail($sformatf("unexpected capture kind: %s", r[i].sprint()));
      endcase
    end
  endfunction

  // A record with the link-layer log: some fired injection reports link events at this node
  // (or the stuck link's sender is here); the failed bit only at the stuck link's node.
  function void link_record(ori_top_err_rec rec);
    bit found;
    bit cap_ok;
    n_link_records++;
    if (!cfg.link_retry) begin
      fail($sformatf("link-layer record on a fabric without the link layer: %s", rec.sprint()));
      return;
    end
    if (!rec.has_link || !rec.status[4]) begin
      fail($sformatf("ERR_STATUS.link and the link log read disagree: %s", rec.sprint()));
    end
    if (rec.link_status[3] && !(stuck_set && rec.router == stuck_router)) begin
      fail($sformatf("link failed outside the stuck link: %s", rec.sprint()));
    end
    found = stuck_set && rec.router == stuck_router;
    if (found) n_stuck_records++;
    // The capture: an event an injection predicts at this node and log port, with the
    // sequence numbers the link document gives (a control-check error reports received 0; a
    // header or payload error is on a flit in sequence: received = expected), or the stuck
    // link's backward-word error or failure.
    cap_ok = !rec.link_status[0] || (found && rec.link_port == stuck_port &&
                                     rec.link_kind inside {5, 6});
    foreach (inj[k]) begin
      int unsigned node;
      int unsigned port;
      if (inj[k].link_evt == 0) continue;
      node = (inj[k].link_evt <= 4) ? inj[k].rx_router : inj[k].tx_router;
      port = (inj[k].link_evt <= 4) ? inj[k].rx_port : inj[k].tx_port;
      if (node != rec.router) continue;
      inj[k].link_captured = 1'b1;
      found                = 1'b1;
      if (rec.link_status[0] && rec.link_kind == inj[k].link_evt && rec.link_port == port &&
          (rec.link_kind != 1 || rec.link_rcv_seq == 0) &&
          (!(rec.link_kind inside {3, 4}) || rec.link_rcv_seq == rec.link_exp_seq)) begin
        cap_ok = 1'b1;
      end
    end
    if (!found) fail($sformatf("link-layer record matches no injection: %s", rec.sprint()));
    else if (!cap_ok) fail($sformatf("link capture matches no injection: %s", rec.sprint()));
    if (rec.link_status == 0) begin
      fail($sformatf("link-layer record with LINK_STATUS zero: %s", rec.sprint()));
    end
  endfunction

  // Link counters of every present port of every node through the driver, against the sum of
  // the model's predictions (header comment); LINK_FAILED zero except at the stuck link.
  task link_final_check();
    int                cnt       [6][7];
    int                v;
    int unsigned       exp;
    int unsigned       retries;
    bit          [5:0] ports;
    int unsigned       n_checked;
    n_checked = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      for (int unsigned p = 0; p < 6; p++) begin
        ports[p] = (p < 5) ? cfg.port_en[r][p] : (cfg.ep_kind[r] != 0);
      end
      drv.link_counts(r, ports, cnt);
      for (int unsigned p = 0; p < 6; p++) begin
        if (!ports[p]) continue;
        for (int unsigned k = 0; k < 6; k++) begin
          if (stuck_set && r == stuck_router && p == stuck_port && k == 4) continue;
          exp = (exp_link.exists(r) && exp_link[r].exists(p) && exp_link[r][p].exists(k)) ?
              exp_link[r][p][k] : 0;
          n_checked += exp;
          if (cnt[p][k] != int'(exp)) begin
            fail($sformatf(
                 "LINK_CNT router %0d port %0d kind %0d reads %0d, the model predicts %0d",
                 r,
                 p,
                 k,
                 cnt[p][k],
                 exp
                 ));
          end
        end
        retries = (exp_link.exists(r) && exp_link[r].exists(p) && exp_link[r][p].exists(5)) ?
            exp_link[r][p][5] : 0;
        if (cnt[p][6] < int'(retries) || cnt[p][6] > int'(LinkReplayDepth * retries)) begin
          fail($sformatf(
               "LINK_CNT router %0d port %0d replayed flits %0d, %0d replays predicted",
               r,
               p,
               cnt[p][6],
               retries
               ));
        end
      end
      drv.link_failed(r, v);
      if (v != ((stuck_set && r == stuck_router) ? (1 << stuck_port) : 0)) begin
        fail($sformatf("LINK_FAILED router %0d reads 0x%0h", r, v));
      end
    end
    foreach (inj[i]) begin
      if (inj[i].fired && inj[i].link_evt != 0 && !inj[i].link_captured) begin
        fail($sformatf("%s: fired, no link-layer record of its node", inj[i].sprint()));
      end
    end
    $display("ERRSB link layer: %0d control-wire injections fired, %0d predicted events %s%0d",
             n_link_fired, n_checked, "checked, link records ", n_link_records);
  endtask

  // ------------------------------------------------------------------------------------------
  // End of test: counters of every present port through the driver, attributions, captures
  // ------------------------------------------------------------------------------------------
  task final_check(bit check_claims);
    int          v;
    int          cnt        [6]   [6];
    int unsigned exp;
    int unsigned n_cnt;
    int unsigned n_fired;
    int unsigned node_uncorr[int];
    bit          node_rec   [int];
    n_cnt   = 0;
    n_fired = 0;
    for (int unsigned r = 0; r < cfg.num_routers; r++) begin
      drv.err_counts(r, cnt);
      for (int unsigned p = 0; p < 6; p++) begin
        if (p < 5 ? !cfg.port_en[r][p] : cfg.ep_kind[r] == 0) continue;
        for (int unsigned k = 0; k < 4; k++) begin
          v = cnt[p][k];
          exp = (exp_cnt.exists(r) && exp_cnt[r].exists(p) && exp_cnt[r][p].exists(k)) ?
              exp_cnt[r][p][k] : 0;
          n_cnt += exp;
          if (v != int'(exp)) begin
            fail($sformatf(
                 "ERR_CNT router %0d port %0d kind %0d reads %0d, %0d injected", r, p, k, v, exp));
          end
        end
      end
    end
    rematch_fired();
    foreach (tx_match[t]) begin
      if (tx_match[t] < 0) begin
        fail($sformatf(
             "%s (MI router %0d, SI router %0d) was accepted as explained, %s",
             tx_what[t],
             tx_mi[t],
             tx_si[t],
             "but no fired injection is left to explain it"
             ));
      end
    end
    foreach (inj[i]) begin
      if (!inj[i].fired) continue;
      n_fired++;
      if (inj[i].poisons()) begin
        node_uncorr[inj[i].rx_router] = 1;
        if (check_claims && inj[i].claims != 1) begin
          fail($sformatf(
               "%s: %0d transactions attributed, expected 1", inj[i].sprint(), inj[i].claims));
        end
      end
    end
    foreach (inj[i]) begin
      if (inj[i].fired && !inj[i].poisons() && inj[i].claims != 0) begin
        fail($sformatf(
             "%s: %0d transactions attributed, expected none", inj[i].sprint(), inj[i].claims));
      end
    end
    if (cfg.link_retry) link_final_check();
    axi5_final_check();
    foreach (recs[i]) node_rec[recs[i].router] = 1'b1;
    foreach (node_uncorr[r]) begin
      if (!node_rec.exists(r)) fail($sformatf("router %0d: uncorrectable errors, no record", r));
    end
    $display("ERRSB %0d injections fired (%0d uncorrectable), %0d counted events checked, %s%0d",
             n_fired, n_uncorr_fired(), n_cnt, "records ", n_records);
    $display(
        "ERRSB %0d transactions attributed to injections, %0d timeout flags, %s%0d, %0d errors",
        n_claims, n_timeout_flags, "overflow records after a released capture ", n_ovf_only,
        errors);
  endtask

endclass
