// ori_model_link.cpp: one link with retry, cycle by cycle (ori_model_link.h).
#include "ori_model_link.h"

#include <algorithm>

namespace ori {

namespace {

int onehot_index(int v) {
  for (int i = 0; i < kLinkNumVc; i++) {
    if (v == (1 << i)) return i;
  }
  return -1;
}

int popcount(uint32_t v) {
  int c = 0;
  for (; v != 0; v &= v - 1) c++;
  return c;
}

uint32_t low_mask(int w) { return w >= 32 ? 0xffffffffu : ((1u << w) - 1u); }

}  // namespace

uint32_t link_chk(int k, uint32_t data) {
  uint32_t chk = 0;
  for (int i = 0; i < k; i++) {
    if ((data >> i) & 1u) chk ^= secded_column(k, i);
  }
  return chk;
}

bool link_word_bad(int k, uint32_t word) {
  const int r = secded_chk_w(k);
  const uint32_t data = word & low_mask(k);
  const uint32_t chk = (word >> k) & low_mask(r);
  return (link_chk(k, data) ^ chk) != 0;
}

LinkPair::LinkPair(int cfg, int depth, int cred_w, int lookahead)
    : cfg_(cfg), depth_(depth), cred_w_(cred_w), lookahead_(lookahead) {
  hdr_k_ = hdr_data_w(cfg);
  pl_k_ = flit_data_w(cfg);
  fwd_chk_w_ = secded_chk_w(kLinkFwdDataW);
  bwd_chk_w_ = secded_chk_w(bwd_data_w());
  reset();
}

void LinkPair::reset() {
  for (Entry& e : buf_) e = Entry();
  ack_ = snd_ = wr_ = hi_ = 0;
  sgen_ = 0;
  cum_q_.fill(0);
  cnt_.fill(depth_);
  rcnt_ = bcnt_ = 0;
  failed_ = fail_reported_ = false;
  link_ = FwdWord();
  link_.ctrl = fwd_encode(0, 0, 0);
  exp_ = 0;
  drop_ = false;
  rgen_ = 0;
  cum_.fill(0);
  bwd_q_ = bwd_encode(cum_, 0, 0, 0);
  out_ = LinkCycleOut();
  retries_ = replayed_ = accepted_ = 0;
  rx_evt_count_.fill(0);
  tx_evt_count_.fill(0);
  acc_cls_count_.fill(0);
  marked_sent_ = 0;
  error_ = "";
  rule_errors_ = 0;
}

uint32_t LinkPair::fwd_encode(int valid, int seq, int gen, bool pre_hdr, bool pre_pl) const {
  const uint32_t data = static_cast<uint32_t>(valid & low_mask(kLinkNumVc)) |
                        (static_cast<uint32_t>(seq & (kLinkSeqSpace - 1)) << kLinkNumVc) |
                        (static_cast<uint32_t>(gen & 1) << (kLinkNumVc + kLinkSeqW)) |
                        (static_cast<uint32_t>(pre_hdr ? 1 : 0) << kLinkPreHdrBit) |
                        (static_cast<uint32_t>(pre_pl ? 1 : 0) << kLinkPrePlBit);
  return data | (link_chk(kLinkFwdDataW, data) << kLinkFwdDataW);
}

// A clean codeword has syndrome 0, so the syndrome of a damaged one is that of its flips.
bool LinkPair::pre_hdr_of(const FlitMask& m) const {
  const Mask hm = {m.hdr & low_mask(hdr_k_ + secded_chk_w(hdr_k_)), 0, 0, 0};
  return secded_decode(hdr_k_, secded_syndrome(hdr_k_, hm), nullptr) == Decode::kUncorrectable;
}

bool LinkPair::pre_pl_of(const FlitMask& m) const {
  return secded_decode(pl_k_, secded_syndrome(pl_k_, m.pl), nullptr) == Decode::kUncorrectable;
}

uint32_t LinkPair::bwd_encode(const std::array<int, kLinkNumVc>& cum, int seq, int nack,
                              int gen) const {
  uint32_t data = 0;
  for (int v = 0; v < kLinkNumVc; v++) {
    data |= (static_cast<uint32_t>(cum[v]) & low_mask(cred_w_)) << (v * cred_w_);
  }
  const int s = kLinkNumVc * cred_w_;
  data |= (static_cast<uint32_t>(seq) & (kLinkSeqSpace - 1)) << s;
  data |= (static_cast<uint32_t>(nack) & 1u) << (s + kLinkSeqW);
  data |= (static_cast<uint32_t>(gen) & 1u) << (s + kLinkSeqW + 1);
  return data | (link_chk(bwd_data_w(), data) << bwd_data_w());
}

bool LinkPair::bwd_decode(uint32_t word, std::array<int, kLinkNumVc>* cum, int* seq, int* nack,
                          int* gen) const {
  const int k = bwd_data_w();
  const uint32_t data = word & low_mask(k);
  for (int v = 0; v < kLinkNumVc; v++) {
    (*cum)[v] = static_cast<int>((data >> (v * cred_w_)) & low_mask(cred_w_));
  }
  const int s = kLinkNumVc * cred_w_;
  *seq = static_cast<int>((data >> s) & (kLinkSeqSpace - 1));
  *nack = static_cast<int>((data >> (s + kLinkSeqW)) & 1u);
  *gen = static_cast<int>((data >> (s + kLinkSeqW + 1)) & 1u);
  return !link_word_bad(k, word);
}

const LinkCycleOut& LinkPair::eval(uint32_t fwd_ctrl_mask, const FlitMask& flit_mask,
                                   uint32_t bwd_mask) {
  LinkCycleOut o;
  // ---- Sender outputs from its registers
  const bool room = occupied() <= kLinkReplayDepth - lookahead_;
  for (int v = 0; v < kLinkNumVc; v++) {
    if (cnt_[v] > 0 && room) o.credit_avail |= 1 << v;
  }
  o.fwd = link_;
  o.perf_replay = link_.replayed && link_.flit.id >= 0;
  o.perf_failed = failed_;
  // ---- Wire
  o.fwd_ctrl_wire = link_.ctrl ^ (fwd_ctrl_mask & low_mask(fwd_w()));
  o.bwd = bwd_q_;
  o.bwd_wire = bwd_q_ ^ (bwd_mask & low_mask(bwd_w()));
  // Flips of the flit as received against its clean codewords: the damage it carried when
  // offered (held in the replay buffer), the link-register injection and the wire.
  FlitMask fm;
  fm.hdr = (link_.flit.pre.hdr ^ link_.flip.hdr ^ flit_mask.hdr) &
           low_mask(hdr_k_ + secded_chk_w(hdr_k_));
  for (int i = 0; i < 4; i++) fm.pl[i] = link_.flit.pre.pl[i] ^ link_.flip.pl[i] ^ flit_mask.pl[i];
  // ---- Receiver: classification of the arriving word
  const uint32_t fdata = o.fwd_ctrl_wire & low_mask(kLinkFwdDataW);
  const int valid = static_cast<int>(fdata & low_mask(kLinkNumVc));
  const int seq = static_cast<int>((fdata >> kLinkNumVc) & (kLinkSeqSpace - 1));
  const int gen = static_cast<int>((fdata >> (kLinkNumVc + kLinkSeqW)) & 1u);
  const bool m_hdr = ((fdata >> kLinkPreHdrBit) & 1u) != 0;
  const bool m_pl = ((fdata >> kLinkPrePlBit) & 1u) != 0;
  o.rx_pre_hdr = m_hdr;
  o.rx_pre_pl = m_pl;
  int exp_n = exp_;
  bool drop_n = drop_;
  int rgen_n = rgen_;
  bool nack = false;
  // A mark on an idle word is a word the sender never sends: a control-check failure.
  o.ctrl_bad = link_word_bad(kLinkFwdDataW, o.fwd_ctrl_wire) || popcount(valid) > 1 ||
               (valid == 0 && (m_hdr || m_pl));
  if (o.ctrl_bad) {
    o.rx_evt = {kLinkErrCtrl, exp_, 0};
    nack = !drop_;
  } else {
    o.current = !(drop_ && gen != rgen_);
    if (o.current) {
      const bool in_seq = (seq == exp_);
      if (valid == 0) {
        if (in_seq) {
          drop_n = false;
        } else {
          o.rx_evt = {kLinkErrSeq, exp_, seq};
          nack = true;
        }
      } else if (!in_seq) {
        o.rx_evt = {kLinkErrSeq, exp_, seq};
        nack = true;
      } else {
        const int vc = onehot_index(valid);
        if (link_.flit.id < 0) {
          // A flit the sender never sent passed the control check (four or more flips).
          error_ = "a valid without a flit passed the control check (mask beyond the code)";
          rule_errors_++;
        }
        // Header: detection and correction as the header check of the flit document; the
        // corrected VC field must name the valid's VC.
        const int hr = secded_chk_w(hdr_k_);
        Mask hm = {fm.hdr, 0, 0, 0};
        int bit = -1;
        const Decode hd = secded_decode(hdr_k_, secded_syndrome(hdr_k_, hm), &bit);
        if (hd == Decode::kUncorrectable) {
          o.hdr_bad = true;
        } else {
          uint32_t h = link_.flit.hdr ^ (fm.hdr & low_mask(hdr_k_));
          if (hd == Decode::kCorrected && bit < hdr_k_) h ^= 1u << bit;
          const int idw = id_w(cfg_);
          const int hvc = static_cast<int>((h >> (2 * idw)) & 3u);
          o.hdr_bad = (hvc != vc);
          // Header {head, tail, poison, vc, dst, src}: poison above the VC field.
          o.poison = ((h >> (2 * idw + 2)) & 1u) != 0;
        }
        (void)hr;
        o.pl_bad = secded_decode(pl_k_, secded_syndrome(pl_k_, fm.pl), nullptr) ==
                   Decode::kUncorrectable;
        // Item 4 of the classification, in its order (a .. f).
        if (o.hdr_bad) {
          o.cls = m_hdr ? kClsHdrPre : kClsHdrLink;
        } else if (o.pl_bad) {
          o.cls = m_pl ? kClsPlPre : (o.poison ? kClsPlPoison : kClsPlLink);
        } else {
          o.cls = kClsGood;
        }
        if (o.cls == kClsHdrLink) {
          o.rx_evt = {kLinkErrHdr, exp_, seq};
          nack = true;
        } else if (o.cls == kClsPlLink) {
          o.rx_evt = {kLinkErrPl, exp_, seq};
          nack = true;
        } else {
          // 4b, 4d, 4e, 4f: accepted; 4d reports LinkErrPl without a NACK.
          if (o.cls == kClsPlPoison) o.rx_evt = {kLinkErrPl, exp_, seq};
          o.acc = true;
          o.acc_vc = vc;
          o.acc_flit = link_.flit;
          exp_n = (exp_ + 1) & (kLinkSeqSpace - 1);
          drop_n = false;
        }
      }
    }
  }
  if (nack) {
    drop_n = true;
    rgen_n = rgen_ ^ 1;
  }
  next_exp_ = exp_n;
  next_drop_ = drop_n;
  next_rgen_ = rgen_n;
  // ---- Sender: the backward word as it arrives
  std::array<int, kLinkNumVc> cum{};
  int bseq = 0;
  int bnack = 0;
  int bgen = 0;
  const bool code_ok = bwd_decode(o.bwd_wire, &cum, &bseq, &bnack, &bgen);
  o.bwd_bad = !code_ok || seq_diff(bseq, ack_) > seq_diff(hi_, ack_);
  bwd_cum_ = cum;
  bwd_seq_ = bseq;
  bwd_nack_ = bnack;
  bwd_gen_ = bgen;
  int bcnt_n = bcnt_;
  int rcnt_n = rcnt_;
  if (o.bwd_bad) {
    o.tx_evt = {kLinkErrBwd, ack_, bseq};
    bcnt_n = std::min(bcnt_ + 1, kLinkRetryLimit);
  } else {
    bcnt_n = 0;
    if (bseq != ack_ || wr_ == ack_) rcnt_n = 0;
    if (bnack != 0 && bgen != sgen_) {
      o.nack_start = true;
      o.perf_retry = true;
      rcnt_n = std::min(rcnt_ + 1, kLinkRetryLimit);
    }
  }
  fail_now_ = !fail_reported_ &&
              ((bcnt_n >= kLinkRetryLimit && bcnt_ < kLinkRetryLimit) ||
               (rcnt_n >= kLinkRetryLimit && rcnt_ < kLinkRetryLimit));
  // The failure event takes the cycle's event slot (it is reported once; a LinkErrBwd of the
  // same word is not reported separately).
  if (fail_now_) o.tx_evt = {kLinkErrFail, ack_, bseq};
  next_bcnt_ = bcnt_n;
  next_rcnt_ = rcnt_n;
  out_ = o;
  return out_;
}

LinkCommitOut LinkPair::commit(const LinkCycleIn& in) {
  LinkCommitOut c;
  const LinkCycleOut& o = out_;
  const char* rule = nullptr;
  if (in.consume != 0 && onehot_index(in.consume) < 0) rule = "grant not one-hot";
  if ((in.consume & ~o.credit_avail) != 0) rule = "grant without credit_avail";
  if (in.nxt_valid != 0 && onehot_index(in.nxt_valid) < 0) rule = "offer not one-hot";
  if (in.nxt_valid != 0 && occupied() >= kLinkReplayDepth) rule = "offer into a full buffer";
  if (rule != nullptr) {
    error_ = rule;
    rule_errors_++;
  }
  // ---- Totals of the cycle
  if (o.acc) {
    accepted_++;
    acc_cls_count_[o.cls]++;
  }
  if (o.fwd.flit.id >= 0 && (o.fwd.pre_hdr || o.fwd.pre_pl)) marked_sent_++;
  if (o.perf_replay) replayed_++;
  if (o.nack_start) retries_++;
  rx_evt_count_[o.rx_evt.kind]++;
  tx_evt_count_[o.tx_evt.kind]++;
  // ---- Sender: link register from the state of the cycle
  FwdWord nl;
  const bool has_new = in.nxt_valid != 0;
  LinkFlit nf = in.nxt;
  nf.vc = has_new ? onehot_index(in.nxt_valid) : nf.vc;
  // The detector beside the replay-buffer write: the marks of the flit as offered.
  const bool nf_hdr = has_new && pre_hdr_of(nf.pre);
  const bool nf_pl = has_new && pre_pl_of(nf.pre);
  int snd_n = snd_;
  int wr_n = wr_;
  int hi_n = hi_;
  if (snd_ != wr_) {
    const Entry& e = buf_[snd_ % kLinkReplayDepth];
    nl.flit = e.flit;
    nl.pre_hdr = e.pre_hdr;
    nl.pre_pl = e.pre_pl;
    nl.ctrl = fwd_encode(1 << nl.flit.vc, snd_, sgen_, e.pre_hdr, e.pre_pl);
    nl.replayed = seq_diff(snd_, ack_) < seq_diff(hi_, ack_);
    if (snd_ == hi_) hi_n = (hi_ + 1) & (kLinkSeqSpace - 1);
    snd_n = (snd_ + 1) & (kLinkSeqSpace - 1);
    if (has_new) {
      buf_[wr_ % kLinkReplayDepth] = {nf, nf_hdr, nf_pl};
      wr_n = (wr_ + 1) & (kLinkSeqSpace - 1);
    }
  } else if (has_new) {
    nl.flit = nf;
    nl.pre_hdr = nf_hdr;
    nl.pre_pl = nf_pl;
    nl.ctrl = fwd_encode(in.nxt_valid, snd_, sgen_, nf_hdr, nf_pl);
    buf_[wr_ % kLinkReplayDepth] = {nf, nf_hdr, nf_pl};
    snd_n = (snd_ + 1) & (kLinkSeqSpace - 1);
    wr_n = (wr_ + 1) & (kLinkSeqSpace - 1);
    hi_n = wr_n;
  } else {
    nl.ctrl = fwd_encode(0, snd_, sgen_);
  }
  if (nl.flit.id >= 0) {
    nl.flip = in.flit_flip;
    c.enter_valid = 1 << nl.flit.vc;
    if (in.fwd_arm) {
      nl.ctrl ^= in.fwd_mask & low_mask(fwd_w());
      c.fwd_fire = true;
    }
  }
  // ---- Sender: backward word of the cycle
  int ack_n = ack_;
  int sgen_n = sgen_;
  for (int v = 0; v < kLinkNumVc; v++) {
    if ((in.consume >> v) & 1) cnt_[v]--;
  }
  if (!o.bwd_bad) {
    for (int v = 0; v < kLinkNumVc; v++) {
      cnt_[v] += (bwd_cum_[v] - cum_q_[v]) & static_cast<int>(low_mask(cred_w_));
      cum_q_[v] = bwd_cum_[v];
    }
    ack_n = bwd_seq_;
    if (o.nack_start) {
      snd_n = bwd_seq_;
      sgen_n = bwd_gen_;
    }
  }
  if (fail_now_) fail_reported_ = true;
  failed_ = failed_ || fail_now_;
  bcnt_ = next_bcnt_;
  rcnt_ = next_rcnt_;
  // The send high-water mark never lies behind the acknowledgement.
  if (seq_diff(hi_n, ack_n) > seq_diff(wr_n, ack_n)) hi_n = ack_n;
  ack_ = ack_n;
  snd_ = snd_n;
  wr_ = wr_n;
  hi_ = hi_n;
  sgen_ = sgen_n;
  link_ = nl;
  // ---- Receiver
  for (int v = 0; v < kLinkNumVc; v++) {
    const int due = ((in.leave >> v) & 1) + ((in.disc >> v) & 1);
    cum_[v] = (cum_[v] + due) & static_cast<int>(low_mask(cred_w_));
  }
  exp_ = next_exp_;
  drop_ = next_drop_;
  rgen_ = next_rgen_;
  bwd_q_ = bwd_encode(cum_, exp_, drop_ ? 1 : 0, rgen_);
  if (in.bwd_arm) {
    bwd_q_ ^= in.bwd_mask & low_mask(bwd_w());
    c.bwd_fire = true;
  }
  return c;
}

}  // namespace ori
