// ori_model_link.h: reference model of one link with retry (C++ reference model document,
// "Link layer with retry").
//
// Written from the link document (sequence space, link words, receiver, sender, lost NACK,
// cumulative credits, link failure, module ports) and the flit document ("SECDED code"), never
// from the RTL. The model is one sender, the wire and one receiver, cycle by cycle: the
// link document fixes every register and every decision in the cycle, so the model predicts
// the words on both directions of the link, the receiver's accept and events, the sender's
// grant condition, events and counter events in every cycle, from the inputs of the pair
// alone (grants, offered flits, bit flips on the wire and at the injection inputs, the
// receiver buffer's credits that fall due).
#ifndef ORI_MODEL_LINK_H
#define ORI_MODEL_LINK_H

#include <array>
#include <cstdint>
#include <vector>

#include "ori_model_rel.h"

namespace ori {

// Constants of the link document, the same on every configuration.
constexpr int kLinkNumVc = 3;
constexpr int kLinkReplayDepth = 4;
constexpr int kLinkSeqW = 3;
constexpr int kLinkSeqSpace = 1 << kLinkSeqW;
constexpr int kLinkRetryLimit = 8;
// Forward control codeword: data {pre_pl, pre_hdr, gen, seq, valid}, 9 bits, 5 check bits
// (link document, "Link words"; the marks of section "Errors that enter the link").
constexpr int kLinkFwdDataW = kLinkNumVc + kLinkSeqW + 3;
constexpr int kLinkPreHdrBit = kLinkNumVc + kLinkSeqW + 1;
constexpr int kLinkPrePlBit = kLinkNumVc + kLinkSeqW + 2;
// link_err_e
enum LinkErr : int {
  kLinkErrNone = 0,
  kLinkErrCtrl = 1,
  kLinkErrSeq = 2,
  kLinkErrHdr = 3,
  kLinkErrPl = 4,
  kLinkErrBwd = 5,
  kLinkErrFail = 6
};

struct LinkEvt {
  int kind = kLinkErrNone;
  int exp_seq = 0;
  int rcv_seq = 0;
};

// Flip masks of a flit's two codewords (header codeword bit i at bit i, payload codeword
// bit i at bit i % 32 of word i / 32).
struct FlitMask {
  uint32_t hdr = 0;
  Mask pl = {0, 0, 0, 0};
  bool any() const { return hdr != 0 || pl[0] != 0 || pl[1] != 0 || pl[2] != 0 || pl[3] != 0; }
};

// A flit as the bench offers it: an identifier the bench maps to its codewords, the header
// data bits of the clean flit (for the VC check after a miscorrection and the poison bit) and
// the one-hot VC. pre: the damage the flit already carries when it is offered to the sender
// (the injection site before the replay buffer, or an upset in a buffer upstream), as flips
// of its clean codewords; the replay buffer holds it with the flit, so every sending carries
// it.
struct LinkFlit {
  int id = -1;
  int vc = 0;
  uint32_t hdr = 0;
  FlitMask pre;
};

// Receiver classification of a current, in-sequence flit (link document, "Receiver", item 4).
enum LinkCls : int {
  kClsNone = 0,      // no current in-sequence flit
  kClsHdrLink = 1,   // 4a header link error: NACK
  kClsHdrPre = 2,    // 4b header error before the link: accepted
  kClsPlLink = 3,    // 4c payload link error: NACK
  kClsPlPoison = 4,  // 4d payload link error on a poisoned flit: accepted, LinkErrPl
  kClsPlPre = 5,     // 4e payload error before the link: accepted
  kClsGood = 6       // 4f good
};

// Forward link register: the control codeword and the flit it carries (id -1: idle).
struct FwdWord {
  uint32_t ctrl = 0;  // {chk, pre_pl, pre_hdr, gen, seq, valid}: the link document's codeword
  LinkFlit flit;
  bool pre_hdr = false;  // the marks the word carries (from the replay-buffer entry)
  bool pre_pl = false;
  FlitMask flip;      // flit injection applied at the register input
  bool replayed = false;
};

// Inputs of the pair in one cycle, applied at the end of the cycle (commit).
struct LinkCycleIn {
  int consume = 0;    // one-hot0 grant
  int nxt_valid = 0;  // one-hot0 VC of the offered new flit
  LinkFlit nxt;       // the offered flit
  FlitMask flit_flip; // flit_flip_i
  bool fwd_arm = false;
  uint32_t fwd_mask = 0;
  bool bwd_arm = false;
  uint32_t bwd_mask = 0;
  int leave = 0;      // credits due: a flit left the receiver's buffer, per VC
  int disc = 0;       // credits due: an accepted flit discarded, per VC
};

// Outputs of the pair in one cycle (eval), with the wire flips of that cycle applied.
struct LinkCycleOut {
  // Sender
  int credit_avail = 0;
  FwdWord fwd;            // link register (before the wire)
  LinkEvt tx_evt;
  bool perf_retry = false;
  bool perf_replay = false;
  bool perf_failed = false;
  // Wire
  uint32_t fwd_ctrl_wire = 0;
  uint32_t bwd_wire = 0;
  // Receiver
  bool acc = false;
  int acc_vc = -1;
  LinkFlit acc_flit;
  LinkEvt rx_evt;
  uint32_t bwd = 0;       // backward register (before the wire)
  bool ctrl_bad = false;
  bool current = false;
  bool hdr_bad = false;
  bool pl_bad = false;
  bool poison = false;      // poison bit of the corrected header (hdr_bad = 0)
  bool rx_pre_hdr = false;  // the marks as received
  bool rx_pre_pl = false;
  int cls = kClsNone;       // LinkCls of the arriving word
  // Sender-side decode of the backward word as it arrives
  bool bwd_bad = false;
  bool nack_start = false;
};

// Per-cycle results of commit: outputs that depend on the inputs of the cycle.
struct LinkCommitOut {
  int enter_valid = 0;      // VC of the flit entering the link register
  bool fwd_fire = false;
  bool bwd_fire = false;
};

class LinkPair {
 public:
  // cfg: configuration index (header and payload widths); depth: the receiver's buffer depth
  // per VC (the sender's counters start at it); cred_w: width of a cumulative count
  // (link_cred_w of the configuration); lookahead: cycles from grant to link register (1, 2).
  LinkPair(int cfg, int depth, int cred_w, int lookahead);
  void reset();
  // Cycle t: outputs from the registers and the wire flips of t.
  const LinkCycleOut& eval(uint32_t fwd_ctrl_mask, const FlitMask& flit_mask, uint32_t bwd_mask);
  // End of cycle t: state update with the inputs of t. Returns the outputs that depend on them.
  // Returns false (and sets error()) when the inputs break the pair's rules: a grant without
  // credit_avail, a non-one-hot grant or offer, an offer into a full replay buffer.
  LinkCommitOut commit(const LinkCycleIn& in);

  // Field widths and encodings of the link document.
  int fwd_w() const { return kLinkFwdDataW + fwd_chk_w_; }
  int bwd_data_w() const { return kLinkNumVc * cred_w_ + kLinkSeqW + 2; }
  int bwd_w() const { return bwd_data_w() + bwd_chk_w_; }
  uint32_t fwd_encode(int valid, int seq, int gen, bool pre_hdr = false,
                      bool pre_pl = false) const;
  // The sender's detector (link document, "Mechanism: detector at the sender"): the header
  // (payload) codeword of a flit offered with damage m is uncorrectable.
  bool pre_hdr_of(const FlitMask& m) const;
  bool pre_pl_of(const FlitMask& m) const;
  uint32_t bwd_encode(const std::array<int, kLinkNumVc>& cum, int seq, int nack, int gen) const;
  static int seq_diff(int a, int b) { return (a - b) & (kLinkSeqSpace - 1); }

  // State, for checks and the self test.
  int credits(int v) const { return cnt_[v]; }
  int occupied() const { return seq_diff(wr_, ack_); }
  int exp() const { return exp_; }
  bool drop() const { return drop_; }
  long long retries() const { return retries_; }
  long long replayed() const { return replayed_; }
  long long accepted() const { return accepted_; }
  long long rx_events(int kind) const { return rx_evt_count_[kind]; }
  // Accepted flits by class: 4b, 4d, 4e; marked flits sent (first sendings and replays).
  long long accepted_cls(int cls) const { return acc_cls_count_[cls]; }
  long long marked_sent() const { return marked_sent_; }
  long long tx_events(int kind) const { return tx_evt_count_[kind]; }
  bool failed() const { return failed_; }
  const char* error() const { return error_; }
  int rule_errors() const { return rule_errors_; }
  const LinkCycleOut& out() const { return out_; }

 private:
  struct Entry {
    LinkFlit flit;
    bool pre_hdr = false;
    bool pre_pl = false;
  };
  bool bwd_decode(uint32_t word, std::array<int, kLinkNumVc>* cum, int* seq, int* nack,
                  int* gen) const;

  int cfg_;
  int depth_;
  int cred_w_;
  int lookahead_;
  int hdr_k_;
  int pl_k_;
  int fwd_chk_w_;
  int bwd_chk_w_;
  // Sender
  std::array<Entry, kLinkReplayDepth> buf_;
  int ack_ = 0;
  int snd_ = 0;
  int wr_ = 0;
  int hi_ = 0;  // next sequence number never sent (entries before it were sent at least once)
  int sgen_ = 0;
  std::array<int, kLinkNumVc> cum_q_{};
  std::array<int, kLinkNumVc> cnt_{};
  int rcnt_ = 0;
  int bcnt_ = 0;
  bool failed_ = false;
  bool fail_reported_ = false;
  FwdWord link_;
  // Receiver
  int exp_ = 0;
  bool drop_ = false;
  int rgen_ = 0;
  std::array<int, kLinkNumVc> cum_{};
  uint32_t bwd_q_ = 0;
  // Cycle state between eval and commit
  LinkCycleOut out_;
  std::array<int, kLinkNumVc> bwd_cum_{};
  int bwd_seq_ = 0;
  int bwd_nack_ = 0;
  int bwd_gen_ = 0;
  int next_exp_ = 0;
  bool next_drop_ = false;
  int next_rgen_ = 0;
  int next_bcnt_ = 0;
  int next_rcnt_ = 0;
  bool fail_now_ = false;
  // Totals
  long long retries_ = 0;
  long long replayed_ = 0;
  long long accepted_ = 0;
  std::array<long long, 7> rx_evt_count_{};
  std::array<long long, 7> tx_evt_count_{};
  std::array<long long, 7> acc_cls_count_{};
  long long marked_sent_ = 0;
  const char* error_ = "";
  int rule_errors_ = 0;
};

// Bits of a data word of k bits protected by the flit document's SECDED columns: check bits.
uint32_t link_chk(int k, uint32_t data);
// Detection: true when word (k data bits, then the check bits) has a nonzero syndrome.
bool link_word_bad(int k, uint32_t word);

}  // namespace ori

#endif  // ORI_MODEL_LINK_H
