// ori_model_link_selftest.cpp: self test of the link-with-retry model (ori_model_link.h).
//
// Checks the model against facts worked out by hand from the link document: codeword widths
// and two encodings from the SECDED columns, the error-free stream (one flit per cycle, at
// most two replay entries occupied), and the cycle of every event, retry and replayed flit
// of hand-traced error cases: an uncorrectable payload, a lost NACK, a control error on an
// idle word (spurious NACK), a lost replayed flit (sequence error), eight bad backward words
// in a row (link failure), plus a corrupted replay of every flit (failure by the replay
// limit, then recovery) and cumulative credits under backward errors; and the errors that enter
// the link (link document, "Errors that enter the link"): the marks' codeword bits, a header
// and a payload damaged before the sender (marked, accepted, no event, retry or replay), a
// poisoned flit whose payload was damaged upstream (accepted) or on the link (accepted with
// LinkErrPl, no NACK), a header link error on a flit marked for its payload (NACK, then the
// replay accepted), a payload link error on a flit marked for its header (accepted), a
// single-bit damage before the sender (not marked) that a single-bit link error makes
// uncorrectable (NACK, replay corrected), a marked flit replayed behind a link error (the
// replay carries the mark), a damaged flit in every flit of a stream (the link never fails),
// and a mark on an idle word (control-check failure). Prints "N passed, N failed"; exit 1 on
// failure.
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "ori_model_link.h"

namespace {

int g_pass = 0;
int g_fail = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    g_pass++;
  } else {
    g_fail++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

void check_eq(long long got, long long want, const std::string& what) {
  check(got == want, what + " (got " + std::to_string(got) + ", expected " +
                         std::to_string(want) + ")");
}

struct Evt {
  int cycle;
  int kind;
  int exp;
  int rcv;
};

struct Trace {
  std::vector<int> acc_ids;
  std::vector<int> acc_cls;
  std::vector<int> acc_cycles;
  std::vector<Evt> rx;
  std::vector<Evt> tx;
  std::vector<int> retry_cycles;
  std::vector<int> replay_cycles;
  int max_occupied = 0;
  int first_failed = -1;
  std::vector<int> mark_cycles;  // cycles whose link-register word carries a mark
  long long marked = 0;
  std::string error;
};

// Masks of one cycle.
struct Inj {
  uint32_t fwd = 0;
  ori::FlitMask flit;
  uint32_t bwd = 0;
};

// Damage of flit `id` when it is offered (before the sender), and its header's poison bit.
struct Pre {
  ori::FlitMask mask;
  bool poison = false;
};
using PreFn = std::function<Pre(int)>;

// Drives one pair: VC0 grants whenever credit_avail allows, up to `flits` flits, offered
// lookahead - 1 cycles after the grant; the receiver's buffer lets each accepted flit leave in
// the next cycle. inj(cycle, out_before_eval) gives the wire flips of a cycle; pre(id) the
// damage each flit carries when it is offered.
Trace run(int cfg, int depth, int lookahead, int flits, int cycles,
          const std::function<Inj(int, const ori::LinkPair&)>& inj,
          const PreFn& pre = [](int) { return Pre(); }) {
  ori::LinkPair p(cfg, depth, 3, lookahead);
  Trace t;
  std::vector<int> pending_offer(cycles + 4, -1);
  std::vector<int> pending_leave(cycles + 4, 0);
  int granted = 0;
  for (int c = 0; c < cycles; c++) {
    const Inj in = inj(c, p);
    const ori::LinkCycleOut& o = p.eval(in.fwd, in.flit, in.bwd);
    if (o.acc) {
      t.acc_ids.push_back(o.acc_flit.id);
      t.acc_cls.push_back(o.cls);
      t.acc_cycles.push_back(c);
      pending_leave[c + 1] |= 1 << o.acc_vc;
    }
    if (o.rx_evt.kind != 0) t.rx.push_back({c, o.rx_evt.kind, o.rx_evt.exp_seq, o.rx_evt.rcv_seq});
    if (o.tx_evt.kind != 0) t.tx.push_back({c, o.tx_evt.kind, o.tx_evt.exp_seq, o.tx_evt.rcv_seq});
    if (o.perf_retry) t.retry_cycles.push_back(c);
    if (o.perf_replay) t.replay_cycles.push_back(c);
    if (o.perf_failed && t.first_failed < 0) t.first_failed = c;
    if (p.occupied() > t.max_occupied) t.max_occupied = p.occupied();
    if (o.fwd.flit.id >= 0 && (o.fwd.pre_hdr || o.fwd.pre_pl)) t.mark_cycles.push_back(c);
    ori::LinkCycleIn ci;
    if (granted < flits && (o.credit_avail & 1)) {
      ci.consume = 1;
      pending_offer[c + lookahead - 1] = granted;
      granted++;
    }
    if (pending_offer[c] >= 0) {
      ci.nxt_valid = 1;
      ci.nxt.id = pending_offer[c];
      ci.nxt.vc = 0;
      // Header {head 1, tail 1, poison 0, vc 0, dst 1, src 2} of the edge fabric (4-bit IDs).
      ci.nxt.hdr = (1u << 12) | (1u << 11) | (1u << 4) | 2u;
      const Pre d = pre(pending_offer[c]);
      ci.nxt.pre = d.mask;
      if (d.poison) ci.nxt.hdr |= 1u << 10;  // poison: bit 2 * IdW + 2
    }
    ci.leave = pending_leave[c];
    p.commit(ci);
    if (p.error()[0] != 0 && t.error.empty()) t.error = p.error();
  }
  t.marked = p.marked_sent();
  return t;
}

ori::FlitMask pl2() {
  ori::FlitMask m;
  m.pl[0] = 0x3;  // two payload bits: uncorrectable
  return m;
}

bool in_order(const Trace& t, int n) {
  if (static_cast<int>(t.acc_ids.size()) != n) return false;
  for (int i = 0; i < n; i++) {
    if (t.acc_ids[i] != i) return false;
  }
  return true;
}

std::string evt_str(const std::vector<Evt>& v) {
  std::string s;
  for (const Evt& e : v) {
    s += "{" + std::to_string(e.cycle) + " k" + std::to_string(e.kind) + " e" +
         std::to_string(e.exp) + " r" + std::to_string(e.rcv) + "}";
  }
  return s;
}

void test_codewords() {
  ori::LinkPair p(0, 6, 3, 2);
  check_eq(p.fwd_w(), 14, "forward codeword 14 bits");
  check_eq(p.bwd_data_w(), 14, "backward data 14 bits");
  check_eq(p.bwd_w(), 20, "backward codeword 20 bits");
  // k = 9, r = 5: data columns 7, 11, 13, 14, 19, 21, 22, 25, 26 (the weight-3 values in
  // ascending order); the marks pre_hdr (bit 7) and pre_pl (bit 8) take 25 and 26.
  check_eq(p.fwd_encode(1, 0, 0), 0x001 | (7u << 9), "forward valid[0]");
  check_eq(p.fwd_encode(0, 1, 0), 0x008 | (14u << 9), "forward seq 1");
  check_eq(p.fwd_encode(0, 0, 1), 0x040 | (22u << 9), "forward gen");
  check_eq(p.fwd_encode(0, 0, 0, true, false), 0x080 | (25u << 9), "forward pre_hdr");
  check_eq(p.fwd_encode(0, 0, 0, false, true), 0x100 | (26u << 9), "forward pre_pl");
  // k = 14, r = 6: bit 12 (nack) takes the 13th weight-3 value: 7, 11, 13, 14, 19, 21, 22, 25,
  // 26, 28, 35, 37, 38.
  check_eq(p.bwd_encode({0, 0, 0}, 0, 1, 0), (1u << 12) | (38u << 14), "backward nack");
  check_eq(p.bwd_encode({0, 0, 0}, 0, 0, 0), 0, "backward reset word");
  check(!ori::link_word_bad(9, p.fwd_encode(5, 3, 1, true, true)), "a codeword is good");
  check(ori::link_word_bad(9, p.fwd_encode(0, 3, 1) ^ 0x1), "one flip is bad");
  check(ori::link_word_bad(9, p.fwd_encode(1, 3, 1) ^ 0x80), "a flipped mark is bad");
  ori::LinkPair h(2, 4, 3, 1);
  check_eq(h.fwd_w(), 14, "hub forward 14 bits");
  check_eq(h.bwd_w(), 20, "hub backward 20 bits");
}

void test_stream() {
  const Trace t = run(0, 6, 2, 40, 80, [](int, const ori::LinkPair&) { return Inj(); });
  check(t.error.empty(), "stream: no rule broken " + t.error);
  check(in_order(t, 40), "stream: 40 flits in order");
  check_eq(t.acc_cycles.front(), 2, "stream: first flit on the link in cycle 2");
  check_eq(t.acc_cycles.back(), 41, "stream: one flit per cycle");
  check_eq(t.max_occupied, 2, "stream: at most two replay entries");
  check(t.rx.empty() && t.tx.empty() && t.retry_cycles.empty(), "stream: no event");
  const Trace n = run(2, 4, 1, 30, 60, [](int, const ori::LinkPair&) { return Inj(); });
  check(in_order(n, 30), "hub, lookahead 1: 30 flits in order");
  check_eq(n.acc_cycles.front(), 1, "lookahead 1: first flit in cycle 1");
  check_eq(n.acc_cycles.back(), 30, "lookahead 1, depth 4: one flit per cycle");
}

// Flit s is on the link in cycle s + 2. An uncorrectable payload on flit 3 (cycle 5): LinkErrPl
// in 5; the NACK word in 6 starts the replay; flits 4 and 5 (cycles 6, 7, old generation) are
// dropped; 3, 4, 5 are replayed in 8..10, flit 6 (written during the replay) follows in 11;
// grants stop at wr - ack = 3 and resume in 11 (flit 7 in 13).
void test_payload_error() {
  const Trace t = run(0, 6, 2, 20, 60, [](int c, const ori::LinkPair&) {
    Inj i;
    if (c == 5) i.flit = pl2();
    return i;
  });
  check(t.error.empty(), "payload error: no rule broken " + t.error);
  check(in_order(t, 20), "payload error: 20 flits in order, once each");
  check(t.rx.size() == 1 && t.rx[0].cycle == 5 && t.rx[0].kind == ori::kLinkErrPl &&
            t.rx[0].exp == 3 && t.rx[0].rcv == 3,
        "payload error: LinkErrPl in 5, exp 3 rcv 3: " + evt_str(t.rx));
  check(t.tx.empty(), "payload error: no sender event");
  check(t.retry_cycles == std::vector<int>({6}), "payload error: retry in 6");
  check(t.replay_cycles == std::vector<int>({8, 9, 10}), "payload error: replays in 8, 9, 10");
  check(t.acc_cycles.size() > 7 && t.acc_cycles[3] == 8 && t.acc_cycles[6] == 11 &&
            t.acc_cycles[7] == 13,
        "payload error: 3 in 8, 6 in 11, 7 in 13");
}

// As above with the first NACK word (cycle 6) hit by one backward flip: LinkErrBwd in 6, the
// level NACK in 7 starts the replay; flit 6 goes out in 8 with the old generation and is
// dropped; 3, 4, 5, 6 are replayed in 9..12.
void test_lost_nack() {
  const Trace t = run(0, 6, 2, 20, 60, [](int c, const ori::LinkPair&) {
    Inj i;
    if (c == 5) i.flit = pl2();
    if (c == 6) i.bwd = 1u << 12;  // the nack bit
    return i;
  });
  check(t.error.empty(), "lost NACK: no rule broken " + t.error);
  check(in_order(t, 20), "lost NACK: 20 flits in order, once each");
  check(t.tx.size() == 1 && t.tx[0].cycle == 6 && t.tx[0].kind == ori::kLinkErrBwd &&
            t.tx[0].exp == 3 && t.tx[0].rcv == 3,
        "lost NACK: LinkErrBwd in 6, ack 3: " + evt_str(t.tx));
  check(t.retry_cycles == std::vector<int>({7}), "lost NACK: retry in 7");
  check(t.replay_cycles == std::vector<int>({9, 10, 11, 12}), "lost NACK: replays in 9..12");
  check_eq(static_cast<long long>(t.rx.size()), 1, "lost NACK: one receiver event");
}

// A control error on an idle word (cycle 3, valid[0] flipped): LinkErrCtrl in 3 (rcv 0), NACK
// word in 4, a retry with nothing to replay; the idle word of the old generation in 5 is
// dropped, the new generation's idle word in 6 (seq 0 = exp) ends the drop; then traffic.
void test_spurious_nack() {
  ori::LinkPair p(0, 6, 3, 2);
  std::vector<Evt> rx;
  std::vector<int> retry;
  std::vector<int> drop;
  for (int c = 0; c < 10; c++) {
    const ori::LinkCycleOut& o = p.eval(c == 3 ? 0x1u : 0u, ori::FlitMask(), 0);
    if (o.rx_evt.kind != 0) rx.push_back({c, o.rx_evt.kind, o.rx_evt.exp_seq, o.rx_evt.rcv_seq});
    if (o.perf_retry) retry.push_back(c);
    ori::LinkCycleIn ci;
    p.commit(ci);
    drop.push_back(p.drop() ? 1 : 0);
  }
  check(rx.size() == 1 && rx[0].cycle == 3 && rx[0].kind == ori::kLinkErrCtrl && rx[0].rcv == 0,
        "spurious NACK: LinkErrCtrl in 3: " + evt_str(rx));
  check(retry == std::vector<int>({4}), "spurious NACK: retry in 4");
  check(drop == std::vector<int>({0, 0, 0, 1, 1, 1, 0, 0, 0, 0}), "spurious NACK: drop in 3..5");
  check_eq(p.replayed(), 0, "spurious NACK: nothing replayed");
  check(p.error()[0] == 0, "spurious NACK: no rule broken");
}

// A control error on flit 3 (cycle 5) and again on its replay (cycle 8): LinkErrCtrl in 5
// (NACK) and in 8 (no NACK under drop); flit 4 of the new generation in 9 is out of sequence:
// LinkErrSeq (exp 3, rcv 4) and a second NACK, served in 10.
void test_lost_replay() {
  const Trace t = run(0, 6, 2, 20, 80, [](int c, const ori::LinkPair&) {
    Inj i;
    if (c == 5 || c == 8) i.fwd = 1u << 3;  // seq bit 0
    return i;
  });
  check(t.error.empty(), "lost replay: no rule broken " + t.error);
  check(in_order(t, 20), "lost replay: 20 flits in order, once each");
  check(t.rx.size() == 3 && t.rx[0].cycle == 5 && t.rx[0].kind == ori::kLinkErrCtrl &&
            t.rx[1].cycle == 8 && t.rx[1].kind == ori::kLinkErrCtrl && t.rx[2].cycle == 9 &&
            t.rx[2].kind == ori::kLinkErrSeq && t.rx[2].exp == 3 && t.rx[2].rcv == 4,
        "lost replay: Ctrl 5, Ctrl 8, Seq 9: " + evt_str(t.rx));
  check(t.retry_cycles == std::vector<int>({6, 10}), "lost replay: retries in 6 and 10");
}

// Eight bad backward words in a row (cycles 10..17): LinkErrBwd in 10..16, LinkErrFail in 17
// (the failure takes the cycle's event), failed from 18; eight more: LinkErrBwd only.
void test_bwd_failure() {
  const Trace t = run(0, 6, 2, 30, 80, [](int c, const ori::LinkPair&) {
    Inj i;
    if ((c >= 10 && c < 18) || (c >= 30 && c < 38)) i.bwd = 1u << 19;  // a check bit
    return i;
  });
  check(t.error.empty(), "backward failure: no rule broken " + t.error);
  check(in_order(t, 30), "backward failure: 30 flits in order");
  int fails = 0;
  int bwds = 0;
  int fail_cycle = -1;
  for (const Evt& e : t.tx) {
    if (e.kind == ori::kLinkErrFail) {
      fails++;
      fail_cycle = e.cycle;
    }
    if (e.kind == ori::kLinkErrBwd) bwds++;
  }
  check_eq(fails, 1, "backward failure: one LinkErrFail");
  check_eq(fail_cycle, 17, "backward failure: in cycle 17");
  check_eq(bwds, 15, "backward failure: 15 LinkErrBwd");
  check_eq(t.first_failed, 18, "backward failure: failed from 18");
}

// Every flit of the first replays corrupted (payload, both bits) until cycle 120: replays
// without progress reach the limit once; then the link recovers and delivers every flit.
void test_replay_limit() {
  const Trace t = run(0, 6, 2, 12, 260, [](int c, const ori::LinkPair& p) {
    Inj i;
    if (c < 120 && p.out().fwd.flit.id >= 0) i.flit = pl2();
    (void)p;
    return i;
  });
  int fails = 0;
  for (const Evt& e : t.tx) fails += e.kind == ori::kLinkErrFail;
  check(t.error.empty(), "replay limit: no rule broken " + t.error);
  check_eq(fails, 1, "replay limit: one LinkErrFail");
  check(t.retry_cycles.size() >= 8, "replay limit: at least 8 retries");
  check(t.first_failed > 0 && t.first_failed < 120, "replay limit: failed while corrupted");
  check(in_order(t, 12), "replay limit: recovers, 12 flits in order");
}

// Cumulative credits: 200 flits on a depth-4 buffer that holds each flit 3 cycles, one
// backward flip every third cycle: every flit accepted once, every credit back at the end.
void test_credits() {
  ori::LinkPair p(2, 4, 3, 1);
  std::vector<int> leave(2000, 0);
  int granted = 0;
  int accepted = 0;
  bool order = true;
  for (int c = 0; c < 1500; c++) {
    const ori::LinkCycleOut& o = p.eval(0, ori::FlitMask(), (c % 3 == 0) ? (1u << (c % 20)) : 0);
    if (o.acc) {
      order = order && (o.acc_flit.id == accepted);
      accepted++;
      leave[c + 3] |= 1 << o.acc_vc;
    }
    ori::LinkCycleIn ci;
    const int v = c % 3;
    if (granted < 200 && ((o.credit_avail >> v) & 1)) {
      ci.consume = 1 << v;
      ci.nxt_valid = 1 << v;
      ci.nxt.id = granted;
      ci.nxt.hdr = static_cast<uint32_t>(v) << 6;  // hub: 3-bit IDs, vc at bits 7:6
      granted++;
    }
    ci.leave = leave[c];
    p.commit(ci);
  }
  check(p.error()[0] == 0, std::string("credits: no rule broken ") + p.error());
  check_eq(accepted, 200, "credits: 200 flits accepted");
  check(order, "credits: in order");
  check(p.credits(0) == 4 && p.credits(1) == 4 && p.credits(2) == 4, "credits: all back");
}

// ---- Errors that enter the link -------------------------------------------------------------

Pre pre_at(int id, int want, const ori::FlitMask& m, bool poison = false) {
  Pre d;
  if (id == want) {
    d.mask = m;
    d.poison = poison;
  }
  return d;
}

ori::FlitMask hdr2() {
  ori::FlitMask m;
  m.hdr = 0x3;  // two header data bits: uncorrectable
  return m;
}

ori::FlitMask pl1(uint32_t bit) {
  ori::FlitMask m;
  m.pl[0] = 1u << bit;
  return m;
}

Inj no_inj(int, const ori::LinkPair&) { return Inj(); }

// Every class but `cls` at position `pos` is 4f (good); the list has n entries.
bool classes(const Trace& t, int n, int pos, int cls) {
  if (static_cast<int>(t.acc_cls.size()) != n) return false;
  for (int i = 0; i < n; i++) {
    if (t.acc_cls[i] != (i == pos ? cls : ori::kClsGood)) return false;
  }
  return true;
}

// Flit 3 offered with an uncorrectable header (case 4b) or payload (case 4e): marked in its word
// (cycle 5), accepted in sequence, no event, retry or replay; the stream keeps one flit per
// cycle (flit 19 in cycle 21).
void test_pre_hdr_pl() {
  for (int hdr = 1; hdr >= 0; hdr--) {
    const std::string w = hdr ? "header before the link: " : "payload before the link: ";
    const Trace t = run(0, 6, 2, 20, 60, no_inj,
                        [hdr](int id) { return pre_at(id, 3, hdr ? hdr2() : pl2()); });
    check(t.error.empty(), w + "no rule broken " + t.error);
    check(in_order(t, 20), w + "20 flits in order, once each");
    check(classes(t, 20, 3, hdr ? ori::kClsHdrPre : ori::kClsPlPre), w + "flit 3 in its class");
    check(t.rx.empty() && t.tx.empty(), w + "no link event: " + evt_str(t.rx) + evt_str(t.tx));
    check(t.retry_cycles.empty() && t.replay_cycles.empty(), w + "no retry, no replay");
    check(t.mark_cycles == std::vector<int>({5}), w + "marked word in cycle 5 only");
    check_eq(t.acc_cycles.back(), 21, w + "one flit per cycle");
  }
  // The same on the hub's codewords at the NI's lookahead.
  const Trace n = run(2, 4, 1, 20, 60, no_inj, [](int id) { return pre_at(id, 5, pl2()); });
  check(in_order(n, 20) && classes(n, 20, 5, ori::kClsPlPre) && n.rx.empty() &&
            n.retry_cycles.empty(),
        "hub, lookahead 1: payload before the link accepted, no event");
}

// A poisoned flit: its payload damaged upstream (marked, case 4e) or damaged on the link (not
// marked, case 4d: accepted with LinkErrPl in cycle 5, exp 3 rcv 3, and no NACK).
void test_poisoned() {
  const Trace u =
      run(0, 6, 2, 20, 60, no_inj, [](int id) { return pre_at(id, 3, pl2(), true); });
  check(in_order(u, 20) && classes(u, 20, 3, ori::kClsPlPre) && u.rx.empty() &&
            u.retry_cycles.empty() && u.replay_cycles.empty(),
        "poisoned upstream: accepted as 4e, no event, retry or replay");
  const Trace l = run(
      0, 6, 2, 20, 60,
      [](int c, const ori::LinkPair&) {
        Inj i;
        if (c == 5) i.flit = pl2();
        return i;
      },
      [](int id) { return pre_at(id, 3, ori::FlitMask(), true); });
  check(l.error.empty(), "poisoned, payload link error: no rule broken " + l.error);
  check(in_order(l, 20) && classes(l, 20, 3, ori::kClsPlPoison),
        "poisoned, payload link error: accepted as 4d");
  check(l.rx.size() == 1 && l.rx[0].cycle == 5 && l.rx[0].kind == ori::kLinkErrPl &&
            l.rx[0].exp == 3 && l.rx[0].rcv == 3,
        "poisoned, payload link error: LinkErrPl in 5: " + evt_str(l.rx));
  check(l.retry_cycles.empty() && l.replay_cycles.empty() && l.mark_cycles.empty(),
        "poisoned, payload link error: no NACK, no replay, no mark");
  check_eq(l.acc_cycles.back(), 21, "poisoned, payload link error: one flit per cycle");
}

// Errors of both kinds in one flit. Payload marked, header hit on the link in its first
// sending (cycle 5): case 4a, LinkErrHdr and the replay of 3, 4, 5 in 8..10 as for a payload
// link error, and the replay of 3 (marked again) accepted as 4e. Header marked, payload hit
// on the link: case 4b, accepted, no event.
void test_both_kinds() {
  const Trace a = run(
      0, 6, 2, 20, 60,
      [](int c, const ori::LinkPair&) {
        Inj i;
        if (c == 5) i.flit = hdr2();
        return i;
      },
      [](int id) { return pre_at(id, 3, pl2()); });
  check(a.error.empty(), "payload marked, header link error: no rule broken " + a.error);
  check(in_order(a, 20) && classes(a, 20, 3, ori::kClsPlPre),
        "payload marked, header link error: 20 in order, the replay of 3 accepted as 4e");
  check(a.rx.size() == 1 && a.rx[0].cycle == 5 && a.rx[0].kind == ori::kLinkErrHdr,
        "payload marked, header link error: LinkErrHdr in 5: " + evt_str(a.rx));
  check(a.retry_cycles == std::vector<int>({6}) &&
            a.replay_cycles == std::vector<int>({8, 9, 10}),
        "payload marked, header link error: retry in 6, replays in 8..10");
  check(a.mark_cycles == std::vector<int>({5, 8}), "payload marked: the replay carries the mark");
  check(a.acc_cycles.size() > 3 && a.acc_cycles[3] == 8, "payload marked: 3 accepted in 8");
  const Trace b = run(
      0, 6, 2, 20, 60,
      [](int c, const ori::LinkPair&) {
        Inj i;
        if (c == 5) i.flit = pl2();
        return i;
      },
      [](int id) { return pre_at(id, 3, hdr2()); });
  check(in_order(b, 20) && classes(b, 20, 3, ori::kClsHdrPre) && b.rx.empty() &&
            b.retry_cycles.empty(),
        "header marked, payload link error: accepted as 4b, no event, no retry");
}

// A single-bit damage before the sender is not marked; a single-bit link error in the same
// codeword makes it uncorrectable on arrival (4c: LinkErrPl, NACK), and the replay, with only
// the first bit, is accepted (corrected downstream).
void test_single_pre() {
  const Trace t = run(
      0, 6, 2, 20, 60,
      [](int c, const ori::LinkPair&) {
        Inj i;
        if (c == 5) i.flit = pl1(1);
        return i;
      },
      [](int id) { return pre_at(id, 3, pl1(0)); });
  check(t.error.empty(), "single bit before the link: no rule broken " + t.error);
  check(t.mark_cycles.empty(), "single bit before the link: never marked");
  check(in_order(t, 20) && classes(t, 20, -1, ori::kClsGood),
        "single bit before the link: 20 in order, all good");
  check(t.rx.size() == 1 && t.rx[0].cycle == 5 && t.rx[0].kind == ori::kLinkErrPl,
        "single bit before the link plus one on the link: LinkErrPl in 5: " + evt_str(t.rx));
  check(t.retry_cycles == std::vector<int>({6}), "single bit before the link: retry in 6");
}

// Flit 4 marked (header) behind a payload link error on flit 3 (cycle 5): its first sending
// (cycle 6, old generation) is dropped silently; its replay in cycle 9 carries the mark and is
// accepted as 4b.
void test_marked_replay() {
  const Trace t = run(
      0, 6, 2, 20, 60,
      [](int c, const ori::LinkPair&) {
        Inj i;
        if (c == 5) i.flit = pl2();
        return i;
      },
      [](int id) { return pre_at(id, 4, hdr2()); });
  check(t.error.empty(), "marked replay: no rule broken " + t.error);
  check(in_order(t, 20) && classes(t, 20, 4, ori::kClsHdrPre),
        "marked replay: 20 in order, flit 4 accepted as 4b");
  check(t.mark_cycles == std::vector<int>({6, 9}), "marked replay: marked in 6 and 9");
  check_eq(t.marked, 2, "marked replay: two marked words sent");
  check(t.rx.size() == 1 && t.retry_cycles == std::vector<int>({6}),
        "marked replay: one event, one retry: " + evt_str(t.rx));
}

// Every flit damaged before the sender (uncorrectable payload): every flit accepted as 4e,
// one per cycle, the link never fails (the same damage at the link register fails it:
// test_replay_limit).
void test_every_pre() {
  const Trace t = run(0, 6, 2, 60, 120, no_inj, [](int) { Pre d; d.mask = pl2(); return d; });
  bool all = static_cast<int>(t.acc_cls.size()) == 60;
  for (int c : t.acc_cls) all = all && c == ori::kClsPlPre;
  check(in_order(t, 60) && all, "every flit damaged before the link: 60 accepted as 4e");
  check(t.rx.empty() && t.tx.empty() && t.retry_cycles.empty() && t.first_failed < 0,
        "every flit damaged before the link: no event, no retry, never failed");
  check_eq(t.acc_cycles.back(), 61, "every flit damaged before the link: one per cycle");
}

// An idle word turned into another codeword with a mark set and valid 0 (a word the sender
// never sends): LinkErrCtrl in cycle 3 (rcv 0), a NACK and a retry in 4, as for any control
// error on an idle word.
void test_mark_on_idle() {
  ori::LinkPair p(0, 6, 3, 2);
  const uint32_t m = p.fwd_encode(0, 0, 0, true, false) ^ p.fwd_encode(0, 0, 0);
  std::vector<Evt> rx;
  std::vector<int> retry;
  for (int c = 0; c < 8; c++) {
    const ori::LinkCycleOut& o = p.eval(c == 3 ? m : 0u, ori::FlitMask(), 0);
    if (o.rx_evt.kind != 0) rx.push_back({c, o.rx_evt.kind, o.rx_evt.exp_seq, o.rx_evt.rcv_seq});
    if (o.perf_retry) retry.push_back(c);
    p.commit(ori::LinkCycleIn());
  }
  check(rx.size() == 1 && rx[0].cycle == 3 && rx[0].kind == ori::kLinkErrCtrl && rx[0].rcv == 0,
        "mark on an idle word: LinkErrCtrl in 3: " + evt_str(rx));
  check(retry == std::vector<int>({4}), "mark on an idle word: retry in 4");
}

}  // namespace

int main() {
  test_codewords();
  test_stream();
  test_payload_error();
  test_lost_nack();
  test_spurious_nack();
  test_lost_replay();
  test_bwd_failure();
  test_replay_limit();
  test_credits();
  test_pre_hdr_pl();
  test_poisoned();
  test_both_kinds();
  test_single_pre();
  test_marked_replay();
  test_every_pre();
  test_mark_on_idle();
  std::printf("link model self test: %d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
