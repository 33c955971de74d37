// ori_model_link_dpi.cpp: DPI-C functions of the link-with-retry model (C++ reference model
// document, "Link layer with retry"; imports in dv/common/ori_model_link_dpi_pkg.sv). Compile
// together with ori_model.cpp, ori_model_rel.cpp and ori_model_link.cpp. A bench may keep
// several pairs (one per link); each is named by the handle ori_model_link_new returns.
#include <memory>
#include <vector>

#include "ori_model_link.h"

namespace {

std::vector<std::unique_ptr<ori::LinkPair>> g_pairs;
// Per pair: the damage of the flit offered in the next commit (ori_model_link_set_pre).
std::vector<ori::FlitMask> g_pre;

ori::LinkPair* pair_of(int h) {
  if (h < 0 || h >= static_cast<int>(g_pairs.size())) return nullptr;
  return g_pairs[h].get();
}

ori::FlitMask flit_mask(int hdr, int pl0, int pl1, int pl2) {
  ori::FlitMask m;
  m.hdr = static_cast<uint32_t>(hdr);
  m.pl = {static_cast<uint32_t>(pl0), static_cast<uint32_t>(pl1), static_cast<uint32_t>(pl2),
          0};
  return m;
}

}  // namespace

extern "C" {

// A pair for configuration cfg (0..3), receiver depth per VC, cumulative-count width and
// lookahead (1 NI, 2 router). Returns its handle, -1 for bad arguments.
int ori_model_link_new(int cfg, int depth, int cred_w, int lookahead) {
  if (ori::flit_data_w(cfg) < 0 || depth < 1 || cred_w < 1 || cred_w > 8 || lookahead < 1 ||
      lookahead > 2) {
    return -1;
  }
  g_pairs.push_back(std::make_unique<ori::LinkPair>(cfg, depth, cred_w, lookahead));
  g_pre.emplace_back();
  return static_cast<int>(g_pairs.size()) - 1;
}

// Both ends reset. 0, or -1 for a bad handle.
int ori_model_link_reset(int h) {
  ori::LinkPair* p = pair_of(h);
  if (p == nullptr) return -1;
  p->reset();
  return 0;
}

// Cycle outputs with the wire flips of the cycle (forward control codeword, flit header and
// payload codewords, backward codeword). 0, or -1 for a bad handle.
int ori_model_link_eval(int h, int fwd_mask, int hdr_mask, int pl0, int pl1, int pl2,
                        int bwd_mask) {
  ori::LinkPair* p = pair_of(h);
  if (p == nullptr) return -1;
  p->eval(static_cast<uint32_t>(fwd_mask), flit_mask(hdr_mask, pl0, pl1, pl2),
          static_cast<uint32_t>(bwd_mask));
  return 0;
}

// One output of the last eval: 0 credit_avail, 1 forward control codeword of the link
// register, 2 its flit id (-1 idle), 3 its header flip, 4..6 its payload flip words, 7..9
// sender event kind, exp_seq, rcv_seq, 10 perf retry, 11 perf replay, 12 perf failed, 13 acc,
// 14 accepted VC, 15 accepted id, 16..18 receiver event kind, exp_seq, rcv_seq, 19 backward
// register word, 20 ctrl_bad, 21 hdr_bad, 22 pl_bad, 23 current, 24 the backward word as it
// arrives is bad, 25 that word, 26 the receiver's class of the arriving word (ori::LinkCls:
// 0 none, 1 4a, 2 4b, 3 4c, 4 4d, 5 4e, 6 4f), 27 and 28 the marks pre_hdr and pre_pl of the
// link register's word, 29 the poison bit of the corrected arriving header, 30..33 the
// damage the link register's flit carried when it was offered (header, payload words 0..2).
// -1 for a bad handle or field.
int ori_model_link_out(int h, int field) {
  ori::LinkPair* p = pair_of(h);
  if (p == nullptr) return -1;
  const ori::LinkCycleOut& o = p->out();
  switch (field) {
    case 0: return o.credit_avail;
    case 1: return static_cast<int>(o.fwd.ctrl);
    case 2: return o.fwd.flit.id;
    case 3: return static_cast<int>(o.fwd.flip.hdr);
    case 4: return static_cast<int>(o.fwd.flip.pl[0]);
    case 5: return static_cast<int>(o.fwd.flip.pl[1]);
    case 6: return static_cast<int>(o.fwd.flip.pl[2]);
    case 7: return o.tx_evt.kind;
    case 8: return o.tx_evt.exp_seq;
    case 9: return o.tx_evt.rcv_seq;
    case 10: return o.perf_retry ? 1 : 0;
    case 11: return o.perf_replay ? 1 : 0;
    case 12: return o.perf_failed ? 1 : 0;
    case 13: return o.acc ? 1 : 0;
    case 14: return o.acc_vc;
    case 15: return o.acc_flit.id;
    case 16: return o.rx_evt.kind;
    case 17: return o.rx_evt.exp_seq;
    case 18: return o.rx_evt.rcv_seq;
    case 19: return static_cast<int>(o.bwd);
    case 20: return o.ctrl_bad ? 1 : 0;
    case 21: return o.hdr_bad ? 1 : 0;
    case 22: return o.pl_bad ? 1 : 0;
    case 23: return o.current ? 1 : 0;
    case 24: return o.bwd_bad ? 1 : 0;
    case 25: return static_cast<int>(o.bwd_wire);
    case 26: return o.cls;
    case 27: return o.fwd.pre_hdr ? 1 : 0;
    case 28: return o.fwd.pre_pl ? 1 : 0;
    case 29: return o.poison ? 1 : 0;
    case 30: return static_cast<int>(o.fwd.flit.pre.hdr);
    case 31: return static_cast<int>(o.fwd.flit.pre.pl[0]);
    case 32: return static_cast<int>(o.fwd.flit.pre.pl[1]);
    case 33: return static_cast<int>(o.fwd.flit.pre.pl[2]);
    default: return -1;
  }
}

// End of the cycle with its inputs. Returns {bwd_fire, fwd_fire, enter_valid[2:0]} as
// bit 4, bit 3 and bits 2:0; -1 for a bad handle, -2 when the inputs broke a rule of the pair
// (ori_model_link_error gives which).
int ori_model_link_commit(int h, int consume, int nxt_valid, int nxt_id, int nxt_hdr,
                          int flip_hdr, int flip_pl0, int flip_pl1, int flip_pl2, int fwd_arm,
                          int fwd_mask, int bwd_arm, int bwd_mask, int leave, int disc) {
  ori::LinkPair* p = pair_of(h);
  if (p == nullptr) return -1;
  ori::LinkCycleIn in;
  in.consume = consume;
  in.nxt_valid = nxt_valid;
  in.nxt.id = nxt_id;
  in.nxt.hdr = static_cast<uint32_t>(nxt_hdr);
  in.flit_flip = flit_mask(flip_hdr, flip_pl0, flip_pl1, flip_pl2);
  in.fwd_arm = fwd_arm != 0;
  in.fwd_mask = static_cast<uint32_t>(fwd_mask);
  in.bwd_arm = bwd_arm != 0;
  in.bwd_mask = static_cast<uint32_t>(bwd_mask);
  in.leave = leave;
  in.disc = disc;
  in.nxt.pre = g_pre[static_cast<size_t>(h)];
  g_pre[static_cast<size_t>(h)] = ori::FlitMask();
  const int before = p->rule_errors();
  const ori::LinkCommitOut c = p->commit(in);
  if (p->rule_errors() != before) return -2;
  return (c.bwd_fire ? 16 : 0) | (c.fwd_fire ? 8 : 0) | (c.enter_valid & 7);
}

// The damage of the flit offered in the next ori_model_link_commit (flips of its clean header
// and payload codewords before the sender: the injection site before the replay buffer);
// used by that commit only. 0, or -1 for a bad handle.
int ori_model_link_set_pre(int h, int hdr, int pl0, int pl1, int pl2) {
  if (pair_of(h) == nullptr) return -1;
  g_pre[static_cast<size_t>(h)] = flit_mask(hdr, pl0, pl1, pl2);
  return 0;
}

// The last rule the inputs broke ("" while none).
const char* ori_model_link_error(int h) {
  ori::LinkPair* p = pair_of(h);
  return p == nullptr ? "bad handle" : p->error();
}

// Totals and state: 0 retries, 1 replayed flits, 2 accepted flits, 3 + k receiver events of
// kind k (k 1..4), 10 + k sender events of kind k (k 5, 6), 20 + v credit counter of VC v,
// 23 occupied replay entries, 24 exp, 25 drop, 26 failed, 27 flits accepted as header errors
// before the link (4b), 28 as payload errors before the link (4e), 29 as payload link errors
// on a poisoned flit (4d), 30 marked flit words sent (first sendings and replays). -1 for a
// bad handle or field.
int ori_model_link_stat(int h, int which) {
  ori::LinkPair* p = pair_of(h);
  if (p == nullptr) return -1;
  if (which == 0) return static_cast<int>(p->retries());
  if (which == 1) return static_cast<int>(p->replayed());
  if (which == 2) return static_cast<int>(p->accepted());
  if (which >= 4 && which <= 7) return static_cast<int>(p->rx_events(which - 3));
  if (which >= 15 && which <= 16) return static_cast<int>(p->tx_events(which - 10));
  if (which >= 20 && which < 20 + ori::kLinkNumVc) return p->credits(which - 20);
  if (which == 23) return p->occupied();
  if (which == 24) return p->exp();
  if (which == 25) return p->drop() ? 1 : 0;
  if (which == 26) return p->failed() ? 1 : 0;
  if (which == 27) return static_cast<int>(p->accepted_cls(ori::kClsHdrPre));
  if (which == 28) return static_cast<int>(p->accepted_cls(ori::kClsPlPre));
  if (which == 29) return static_cast<int>(p->accepted_cls(ori::kClsPlPoison));
  if (which == 30) return static_cast<int>(p->marked_sent());
  return -1;
}

}  // extern "C"
