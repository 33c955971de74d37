// ori_mi_si_emu: SI-side emulator on an ori_ni_if (the MI's class channels, or an SI flit
// port of the network), written from the packet layouts of the AXI network interface
// specification (ori_ni_layout). It takes request packets (VC2) and W packets (VC1) from the
// ejection side of the interface with random ready, decodes them and hands them to the
// scoreboard, and answers as an SI would, on the injection side: per tag in order, across tags
// in random order, after lat_min..lat_max cycles, with a B flit or R packets on VC0 (random
// valid gaps, held until ready), each carrying the {slot, epoch} of its request. Error
// injection, each a percent per response: an error response (SLVERR or DECERR), a poisoned B
// flit, an RRESP change inside a burst (a new R packet), a poisoned R beat, a truncated final
// R packet (closed by a poisoned tail). Every R head carries first, the burst beat index of
// its first beat. The expected responses are written into the manager's item: the beats of
// the R packets actually sent, in order (the scoreboard places them by the model's padding
// and pads them with SLVERR up to len + 1). With hold set no response is started. The
// scoreboard's plans name single transactions by serial number: a response that never comes
// (lost), one due a set number of cycles after the request packet (late), a poisoned B, an R
// burst split into a set number of packets of which some are not sent. One step per rising
// clock edge.
// Unit mode (my_node < 0): the emulator sits on the MI's own flit port and stands for every
// destination; a packet's node is its destination. Network mode: it sits on the flit port of
// the SI at router my_node; packets arrive with node = source (the MI at mi_node) and its
// responses are injected toward mi_node. Poison is not carried on injection, so the poison
// and truncation knobs apply in unit mode only.
// Stray heads (unit mode): for stray_cycles cycles a single-flit packet on VC1 and one on VC2
// toward the MI in every cycle, beside the responses on VC0 (the MI drains them as discards).
class ori_mi_si_emu;

  virtual ori_ni_if vif;
  ori_mi_scoreboard sb;
  ori_ni_layout lay;
  // Knobs
  int unsigned inj_ready_pct[ori_pkg::NumClasses];
  int unsigned ej_valid_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned err_resp_pct;
  int unsigned poison_b_pct;
  int unsigned poison_r_pct;
  int unsigned resp_change_pct;
  int unsigned trunc_pct;
  bit hold;
  int unsigned stray_cycles;
  int my_node;
  int mi_node;
  // Receive state per class
  bit [127:0] rx_pl[ori_pkg::NumClasses][$];
  int rx_node[ori_pkg::NumClasses];
  // Answer state
  ori_mi_rec pend[int][$];  // per destination * 16 + tag, in request order
  ori_mi_tx_flit_t tx_q[$];
  bit tx_presenting;
  int unsigned n_req;
  int unsigned n_w;
  int unsigned n_b;
  int unsigned n_r_pkts;
  int unsigned n_inj_flits[ori_pkg::NumClasses];
  int unsigned first_inj_cycle[ori_pkg::NumClasses];
  int unsigned last_inj_cycle[ori_pkg::NumClasses];
  int unsigned first_gap_cycle[ori_pkg::NumClasses];  // first cycle without a flit
  int unsigned req_cycles[$];  // cycle of every request flit taken since reset_counts
  int unsigned errors;

  function new(virtual ori_ni_if vif, ori_mi_scoreboard sb, ori_ni_layout lay);
    this.vif = vif;
    this.sb  = sb;
    this.lay = lay;
    foreach (inj_ready_pct[c]) inj_ready_pct[c] = 100;
    ej_valid_pct    = 100;
    lat_min         = 0;
    lat_max         = 0;
    err_resp_pct    = 0;
    poison_b_pct    = 0;
    poison_r_pct    = 0;
    resp_change_pct = 0;
    trunc_pct       = 0;
    hold            = 1'b0;
    stray_cycles    = 0;
    my_node         = -1;
    mi_node         = -1;
    errors          = 0;
    clear();
    reset_counts();
  endfunction

  function void clear();
    foreach (rx_pl[c]) begin
      rx_pl[c].delete();
      rx_node[c] = -1;
    end
    pend.delete();
    tx_q.delete();
    tx_presenting = 1'b0;
  endfunction

  function void reset_counts();
    n_req    = 0;
    n_w      = 0;
    n_b      = 0;
    n_r_pkts = 0;
    req_cycles.delete();
    foreach (n_inj_flits[c]) begin
      n_inj_flits[c]     = 0;
      first_inj_cycle[c] = 0;
      last_inj_cycle[c]  = 0;
      first_gap_cycle[c] = 0;
    end
  endfunction

  function void fail(string msg);
    $error("si_emu: %s", msg);
    errors++;
  endfunction

  function bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  function bit idle();
    bit busy;
    busy = tx_q.size() > 0;
    foreach (pend[t]) busy |= pend[t].size() > 0;
    foreach (rx_pl[c]) busy |= rx_pl[c].size() > 0;
    return !busy;
  endfunction

  function void drive_idle();
    if (vif == null) return;
    vif.ej_ready   <= '0;
    vif.inj_valid  <= '0;
    vif.inj_head   <= '0;
    vif.inj_tail   <= '0;
    vif.inj_poison <= '0;
  endfunction

  function void step();
    // Flits taken from the MI (the interface's ejection side) in the ending cycle
    for (int c = 0; c < ori_pkg::NumClasses; c++) begin
      if (n_inj_flits[c] > 0 && first_gap_cycle[c] == 0 && !vif.ej_valid[c]) begin
        first_gap_cycle[c] = vif.cycle;
      end
      if (vif.ej_valid[c] && vif.ej_ready[c]) begin
        if (n_inj_flits[c] == 0) first_inj_cycle[c] = vif.cycle;
        last_inj_cycle[c] = vif.cycle;
        n_inj_flits[c]++;
        if (c == int'(ori_pkg::MsgReq)) req_cycles.push_back(vif.cycle);
        rx_flit(c, vif.ej_head[c], vif.ej_tail[c], int'(vif.ej_node[c]), 128'(vif.ej_payload[c]));
      end
    end
    // Response flit handshake of the ending cycle
    if (tx_presenting && vif.inj_valid[ori_pkg::MsgRsp] && vif.inj_ready[ori_pkg::MsgRsp]) begin
      // A poisoned head cannot be attributed by the MI: the model does not see it.
      if (tx_q[0].head && !tx_q[0].poison) begin
        sb.on_response_head(tx_q[0].rec, tx_q[0].payload, vif.cycle);
      end
      if (tx_q[0].final_flit) sb.on_response_sent(tx_q[0].rec);
      void'(tx_q.pop_front());
      tx_presenting = 1'b0;
    end
    build_responses();
    // Next cycle
    for (int c = 0; c < ori_pkg::NumClasses; c++) vif.ej_ready[c] <= chance(inj_ready_pct[c]);
    if (!tx_presenting) tx_presenting = tx_q.size() > 0 && chance(ej_valid_pct);
    vif.inj_valid                  <= '0;
    vif.inj_valid[ori_pkg::MsgRsp] <= tx_presenting;
    if (tx_presenting) begin
      vif.inj_head[ori_pkg::MsgRsp]    <= tx_q[0].head;
      vif.inj_tail[ori_pkg::MsgRsp]    <= tx_q[0].tail;
      vif.inj_poison[ori_pkg::MsgRsp]  <= tx_q[0].poison;
      vif.inj_node[ori_pkg::MsgRsp]    <= ori_pkg::MaxNodeW'(tx_q[0].node);
      vif.inj_payload[ori_pkg::MsgRsp] <= tx_q[0].payload;
    end
    if (stray_cycles > 0) begin
      for (int c = int'(ori_pkg::MsgWdata); c <= int'(ori_pkg::MsgReq); c++) begin
        vif.inj_valid[c]   <= 1'b1;
        vif.inj_head[c]    <= 1'b1;
        vif.inj_tail[c]    <= 1'b1;
        vif.inj_poison[c]  <= 1'b0;
        vif.inj_node[c]    <= '0;
        vif.inj_payload[c] <= '0;
      end
      stray_cycles--;
    end
  endfunction

  function void rx_flit(int c, bit head, bit tail, int node, bit [127:0] pl);
    if (head != (rx_pl[c].size() == 0)) begin
      fail($sformatf("class %0d: head=%0d on flit %0d of a packet", c, head, rx_pl[c].size()));
    end
    if (rx_pl[c].size() == 0) rx_node[c] = node;
    else if (node != rx_node[c]) fail($sformatf("class %0d: node changes inside a packet", c));
    rx_pl[c].push_back(pl & ((128'(1) << lay.flit_w) - 1));
    if (!tail) return;
    case (c)
      ori_pkg::MsgReq:   rx_request(rx_pl[c], rx_node[c]);
      ori_pkg::MsgWdata: rx_w(rx_pl[c], rx_node[c]);
      default:           fail("a packet injected on the response class");
    endcase
    rx_pl[c].delete();
  endfunction

  function void rx_request(bit [127:0] pl[$], int node);
    ori_ni_req_t q;
    ori_mi_rec   r;
    bit          is_aw;
    n_req++;
    is_aw = !pl[0][0];
    if (ori_model_axi_dpi_pkg::ori_model_axi_req_flits(
            sb.cfg_idx, int'(is_aw)
        ) != int'(lay.req_flits())) begin
      fail($sformatf("bench layout and model disagree on the %s size", is_aw ? "AW" : "AR"));
    end
    if (pl.size() != lay.req_flits()) begin
      fail($sformatf(
           "%s request packet of %0d flits, layout %0d",
           is_aw ? "AW" : "AR",
           pl.size(),
           lay.req_flits()
           ));
      return;
    end
    lay.unpack_req(lay.join_flits(pl), q);
    if (my_node >= 0 && node != mi_node) begin
      fail($sformatf("request packet from node %0d, the MI is node %0d", node, mi_node));
    end
    r = sb.on_request(q, (my_node >= 0) ? my_node : node, vif.cycle);
    if (r == null) return;
    r.t_req = vif.cycle;
    if (sb.plan_delay.exists(int'(r.it.serial))) begin
      if (sb.plan_delay[int'(r.it.serial)] < 0) begin
        r.lost       = 1'b1;  // the response never comes
        r.by_timeout = 1'b1;
        return;
      end
      r.t_due = vif.cycle + sb.plan_delay[int'(r.it.serial)];
    end else begin
      r.t_due = vif.cycle + $urandom_range(lat_max, lat_min);
    end
    pend[r.exp_code*16+r.tag].push_back(r);
  endfunction

  function void rx_w(bit [127:0] pl[$], int node);
    ori_ni_whead_t                h;
    bit            [MaxStrbW-1:0] strb[$];
    bit            [MaxDataW-1:0] data[$];
    ori_mi_rec                    r;
    n_w++;
    lay.unpack_w_head(ori_ni_layout::bits_t'(pl[0]), h);
    if (h.rest) fail("W head flit: bits above the fields are not zero");
    if (!lay.parse_w(h, pl, strb, data)) begin
      fail($sformatf(
           "W packet tag %0d of %0d flits, layout %0d (beats %0d partial %0d)",
           h.tag,
           pl.size(),
           lay.w_flits(
               int'(h.beats_m1) + 1, h.partial
           ),
           int'(h.beats_m1) + 1,
           h.partial
           ));
      return;
    end
    if (my_node >= 0 && node != mi_node) begin
      fail($sformatf("W packet from node %0d, the MI is node %0d", node, mi_node));
    end
    r = sb.on_w((my_node >= 0) ? my_node : node, h, strb, data);
  endfunction

  function bit [1:0] rand_resp();
    if (!chance(err_resp_pct) || err_resp_pct == 0) return ori_pkg::AxiRespOkay;
    return $urandom_range(1) ? ori_pkg::AxiRespSlverr : ori_pkg::AxiRespDecerr;
  endfunction

  function bit [1:0] other_resp(bit [1:0] prev);
    bit [1:0] v;
    do v = 2'($urandom_range(3)); while (v == prev || v == ori_pkg::AxiRespExokay);
    return v;
  endfunction

  // Starts the answer of one random (destination, tag) whose oldest transaction is due; each
  // SI answers per tag in order, different SIs independently.
  function void build_responses();
    int        cand[$];
    int        t;
    ori_mi_rec r;
    if (hold || tx_q.size() > 2 * (lay.flits_per_beat() * 16 + 1)) return;
    foreach (pend[u]) begin
      if (pend[u].size() > 0) begin
        r = pend[u][0];
        if (r.t_due <= vif.cycle && (!r.it.is_write || r.w_seen)) cand.push_back(u);
      end
    end
    if (cand.size() == 0) return;
    t = cand[$urandom_range(cand.size()-1)];
    r = pend[t].pop_front();
    if (r.it.is_write) build_b(r);
    else build_r(r);
    r.rsp_built = 1'b1;
  endfunction

  function void push_flit(bit head, bit tail, bit poison, int node, ori_ni_layout::bits_t pl,
                          ori_mi_rec r, bit final_flit);
    ori_mi_tx_flit_t f;
    f.head       = head;
    f.tail       = tail;
    f.poison     = poison;
    f.node       = (my_node >= 0) ? mi_node : node;
    f.payload    = 128'(pl) & ((128'(1) << lay.flit_w) - 1);
    f.rec        = r;
    f.final_flit = final_flit;
    tx_q.push_back(f);
  endfunction

  function ori_ni_rsp_t rsp_fields(ori_mi_rec r, bit [1:0] resp);
    ori_ni_rsp_t f;
    f.is_r = !r.it.is_write;
    f.tag = 4'(r.tag);
    f.slot = 4'(r.slot);
    f.epoch = 4'(r.epoch + (sb.plan_epoch_skew.exists(int'(r.it.serial)) ?
                            sb.plan_epoch_skew[int'(r.it.serial)] : 0));
    f.resp = resp;
    f.beats_m1 = '0;
    f.last = 1'b1;
    f.first = '0;
    f.user = 8'($urandom()) & ((8'(1) << lay.user_w) - 1);
    f.rest = 1'b0;
    return f;
  endfunction

  function void build_b(ori_mi_rec r);
    bit [1:0] resp;
    bit       poison;
    resp = rand_resp();
    poison = (chance(poison_b_pct) && poison_b_pct > 0) ||
        sb.plan_poison_b.exists(int'(r.it.serial));
    push_flit(1'b1, 1'b1, poison, r.exp_code, lay.pack_b(rsp_fields(r, resp)), r, 1'b1);
    // A poisoned B is discarded by the MI; the timeout answers the write with SLVERR.
    if (poison) r.by_timeout = 1'b1;
    r.it.exp_resp.delete();
    r.it.exp_resp.push_back((poison || r.wlast_bad) ? ori_pkg::AxiRespSlverr : resp);
    r.it.exp_known = 1'b1;
    n_b++;
  endfunction

  // R packets of one burst: segments of one RRESP each (or the planned number of packets),
  // optional poisoned beat, optional truncation of the final packet; planned packets are not
  // sent. The expected beats are those sent, in order.
  function void build_r(ori_mi_rec r);
    int unsigned                beats;
    int unsigned                seg_start [$];
    int unsigned                split;
    int unsigned                n_pkts;
    bit          [         1:0] resp;
    bit          [MaxDataW-1:0] d;
    int unsigned                fpb;
    int unsigned                lose_mask;
    int                         last_sent;
    ori_ni_rsp_t                f;
    int                         r5;
    beats     = r.it.beats();
    fpb       = lay.flits_per_beat();
    lose_mask = sb.plan_r_lose.exists(int'(r.it.serial)) ? sb.plan_r_lose[int'(r.it.serial)] : 0;
    seg_start.push_back(0);
    if (sb.plan_r_pkts.exists(int'(r.it.serial))) begin
      n_pkts = sb.plan_r_pkts[int'(r.it.serial)];
      for (int unsigned s = 1; s < n_pkts && s < beats; s++)
      seg_start.push_back(s * beats / n_pkts);
    end else if (beats > 1 && chance(resp_change_pct) && resp_change_pct > 0) begin
      split = $urandom_range(beats - 1, 1);
      seg_start.push_back(split);
      if (split + 1 < beats && $urandom_range(1))
        seg_start.push_back($urandom_range(beats - 1, split + 1));
    end
    // The last packet that is sent carries last only if it is the final one.
    last_sent = -1;
    for (int s = 0; s < seg_start.size(); s++) if (!lose_mask[s]) last_sent = s;
    r.it.exp_resp.delete();
    r.it.exp_rdata.delete();
    r.data_chk.delete();
    r.exp_rpoison.delete();
    r.seg_rpoison.delete();
    r.seg_beats.delete();
    r.seg_resp.delete();
    r.seg_data.delete();
    r.seg_chk.delete();
    r.r_pkts_lost = 0;
    resp          = rand_resp();
    for (int unsigned s = 0; s < seg_start.size(); s++) begin
      int unsigned b0;
      int unsigned b1;
      int unsigned sent;
      int          poison_beat;
      int          trunc_beat;
      bit          final_seg;
      bit          lost_seg;
      b0        = seg_start[s];
      b1        = (s + 1 < seg_start.size()) ? seg_start[s+1] : beats;
      final_seg = (s + 1 == seg_start.size());
      lost_seg  = lose_mask[s];
      if (s > 0) resp = other_resp(resp);
      if (lost_seg) begin
        r.r_pkts_lost++;
        n_r_pkts++;
        continue;
      end
      poison_beat = (chance(poison_r_pct) && poison_r_pct > 0) ? int'($urandom_range(b1 - 1, b0)) :
          -1;
      trunc_beat = (final_seg && b1 - b0 >= 2 && chance(trunc_pct) && trunc_pct > 0) ?
          int'($urandom_range(b1 - 2, b0)) : -1;
      sent = (trunc_beat >= 0) ? int'(trunc_beat) + 1 - b0 : b1 - b0;
      f = rsp_fields(r, resp);
      f.beats_m1 = 4'(b1 - b0 - 1);
      f.last = final_seg;
      f.first = 4'(b0);
      push_flit(1'b1, 1'b0, 1'b0, r.exp_code, lay.pack_r_head(f), r, 1'b0);
      r.seg_beats.push_back(b1 - b0);
      for (int unsigned k = b0; k < b1; k++) begin
        bit poisoned;
        bit is_tail;
        d = {$urandom(), $urandom(), $urandom(), $urandom()};
        d &= (MaxDataW'(1) << lay.data_w) - 1;
        if (k < b0 + sent) begin
          poisoned = (int'(k) == poison_beat) || (int'(k) == trunc_beat);
          is_tail  = (k + 1 == b0 + sent);
          for (int unsigned fl = 0; fl < fpb; fl++) begin
            push_flit(1'b0, is_tail && fl + 1 == fpb, poisoned && fl + 1 == fpb, r.exp_code,
                      ori_ni_layout::bits_t'(d >> (fl * lay.flit_w)), r,
                      (int'(s) == last_sent) && is_tail && fl + 1 == fpb);
          end
          if (poisoned && sb.mi_axi5) begin
            // An AXI5 MI passes a beat that arrives poisoned with RPOISON, its data and RRESP
            // as received (the model's outcome for a beat poisoned in the network; the
            // emulator's poison stands for the network's, so the SI's extensions do not enter).
            r5 = ori_model_axi5_dpi_pkg::ori_model_axi5_r_beat(1, 1, 0, 0, 1, int'(resp));
            r.seg_resp.push_back(2'(r5));
            r.seg_chk.push_back(1'b1);
            r.seg_rpoison.push_back((r5 & ori_model_axi5_dpi_pkg::R5Rpoison) != 0);
          end else begin
            r.seg_resp.push_back(poisoned ? ori_pkg::AxiRespSlverr : resp);
            r.seg_chk.push_back(!poisoned);
            r.seg_rpoison.push_back(1'b0);
          end
        end else begin
          // Missing after a truncation: SLVERR without RPOISON, with or without AXI5.
          r.seg_resp.push_back(ori_pkg::AxiRespSlverr);
          r.seg_chk.push_back(1'b0);
          r.seg_rpoison.push_back(1'b0);
        end
        r.seg_data.push_back(d);
      end
      n_r_pkts++;
    end
    // Nothing sent at all: the response is lost.
    if (last_sent < 0) begin
      r.lost       = 1'b1;
      r.by_timeout = 1'b1;
    end
    r.it.exp_known = 1'b1;
  endfunction

endclass
