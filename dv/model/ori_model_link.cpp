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
  error_ = "";
  rule_errors_ = 0;
}

uint32_t LinkPair::fwd_encode(int valid, int seq, int gen) const {
  const uint32_t data = static_cast<uint32_t>(valid & low_mask(kLinkNumVc)) |
                        (static_cast<uint32_t>(seq & (kLinkSeqSpace - 1)) << kLinkNumVc) |
                        (static_cast<uint32_t>(gen & 1) << (kLinkNumVc + kLinkSeqW));
  return data | (link_chk(kLinkFwdDataW, data) << kLinkFwdDataW);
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
  FlitMask fm;
  fm.hdr = (link_.flip.hdr ^ flit_mask.hdr) & low_mask(hdr_k_ + secded_chk_w(hdr_k_));
  for (int i = 0; i < 4; i++) fm.pl[i] = link_.flip.pl[i] ^ flit_mask.pl[i];
  // ---- Receiver: classification of the arriving word
  const uint32_t fdata = o.fwd_ctrl_wire & low_mask(kLinkFwdDataW);
  const int valid = static_cast<int>(fdata & low_mask(kLinkNumVc));
  const int seq = static_cast<int>((fdata >> kLinkNumVc) & (kLinkSeqSpace - 1));
  const int gen = static_cast<int>((fdata >> (kLinkNumVc + kLinkSeqW)) & 1u);
  int exp_n = exp_;
  bool drop_n = drop_;
  int rgen_n = rgen_;
  bool nack = false;
  o.ctrl_bad = link_word_bad(kLinkFwdDataW, o.fwd_ctrl_wire) || popcount(valid) > 1;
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
        }
        (void)hr;
        o.pl_bad = secded_decode(pl_k_, secded_syndrome(pl_k_, fm.pl), nullptr) ==
                   Decode::kUncorrectable;
        if (o.hdr_bad) {
          o.rx_evt = {kLinkErrHdr, exp_, seq};
          nack = true;
        } else if (o.pl_bad) {
          o.rx_evt = {kLinkErrPl, exp_, seq};
          nack = true;
        } else {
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
  if (o.acc) accepted_++;
  if (o.perf_replay) replayed_++;
  if (o.nack_start) retries_++;
  rx_evt_count_[o.rx_evt.kind]++;
  tx_evt_count_[o.tx_evt.kind]++;
  // ---- Sender: link register from the state of the cycle
  FwdWord nl;
  const bool has_new = in.nxt_valid != 0;
  LinkFlit nf = in.nxt;
  nf.vc = has_new ? onehot_index(in.nxt_valid) : nf.vc;
  int snd_n = snd_;
  int wr_n = wr_;
  int hi_n = hi_;
  if (snd_ != wr_) {
    nl.flit = buf_[snd_ % kLinkReplayDepth].flit;
    nl.ctrl = fwd_encode(1 << nl.flit.vc, snd_, sgen_);
    nl.replayed = seq_diff(snd_, ack_) < seq_diff(hi_, ack_);
    if (snd_ == hi_) hi_n = (hi_ + 1) & (kLinkSeqSpace - 1);
    snd_n = (snd_ + 1) & (kLinkSeqSpace - 1);
    if (has_new) {
      buf_[wr_ % kLinkReplayDepth].flit = nf;
      wr_n = (wr_ + 1) & (kLinkSeqSpace - 1);
    }
  } else if (has_new) {
    nl.flit = nf;
    nl.ctrl = fwd_encode(in.nxt_valid, snd_, sgen_);
    buf_[wr_ % kLinkReplayDepth].flit = nf;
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
