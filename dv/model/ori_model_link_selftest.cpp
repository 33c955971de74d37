// ori_model_link_selftest.cpp: self test of the link-with-retry model (ori_model_link.h).
//
// Checks the model against facts worked out by hand from the link document: codeword widths
// and two encodings from the SECDED columns, the error-free stream (one flit per cycle, at
// most two replay entries occupied), and the cycle of every event, retry and replayed flit
// of hand-traced error cases: an uncorrectable payload, a lost NACK, a control error on an
// idle word (spurious NACK), a lost replayed flit (sequence error), eight bad backward words
// in a row (link failure), plus a corrupted replay of every flit (failure by the replay
// limit, then recovery) and cumulative credits under backward errors. Prints
// "N passed, N failed"; exit 1 on failure.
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
  std::vector<int> acc_cycles;
  std::vector<Evt> rx;
  std::vector<Evt> tx;
  std::vector<int> retry_cycles;
  std::vector<int> replay_cycles;
  int max_occupied = 0;
  int first_failed = -1;
  std::string error;
};

// Masks of one cycle.
struct Inj {
  uint32_t fwd = 0;
  ori::FlitMask flit;
  uint32_t bwd = 0;
};

// Drives one pair: VC0 grants whenever credit_avail allows, up to `flits` flits, offered
// lookahead - 1 cycles after the grant; the receiver's buffer lets each accepted flit leave in
// the next cycle. inj(cycle, out_before_eval) gives the wire flips of a cycle.
Trace run(int cfg, int depth, int lookahead, int flits, int cycles,
          const std::function<Inj(int, const ori::LinkPair&)>& inj) {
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
      t.acc_cycles.push_back(c);
      pending_leave[c + 1] |= 1 << o.acc_vc;
    }
    if (o.rx_evt.kind != 0) t.rx.push_back({c, o.rx_evt.kind, o.rx_evt.exp_seq, o.rx_evt.rcv_seq});
    if (o.tx_evt.kind != 0) t.tx.push_back({c, o.tx_evt.kind, o.tx_evt.exp_seq, o.tx_evt.rcv_seq});
    if (o.perf_retry) t.retry_cycles.push_back(c);
    if (o.perf_replay) t.replay_cycles.push_back(c);
    if (o.perf_failed && t.first_failed < 0) t.first_failed = c;
    if (p.occupied() > t.max_occupied) t.max_occupied = p.occupied();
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
    }
    ci.leave = pending_leave[c];
    p.commit(ci);
    if (p.error()[0] != 0 && t.error.empty()) t.error = p.error();
  }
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
  check_eq(p.fwd_w(), 12, "forward codeword 12 bits");
  check_eq(p.bwd_data_w(), 14, "backward data 14 bits");
  check_eq(p.bwd_w(), 20, "backward codeword 20 bits");
  // k = 7, r = 5: data columns 7, 11, 13, 14, 19, 21, 22.
  check_eq(p.fwd_encode(1, 0, 0), 0x001 | (7u << 7), "forward valid[0]");
  check_eq(p.fwd_encode(0, 1, 0), 0x008 | (14u << 7), "forward seq 1");
  check_eq(p.fwd_encode(0, 0, 1), 0x040 | (22u << 7), "forward gen");
  // k = 14, r = 6: bit 12 (nack) takes the 13th weight-3 value: 7, 11, 13, 14, 19, 21, 22, 25,
  // 26, 28, 35, 37, 38.
  check_eq(p.bwd_encode({0, 0, 0}, 0, 1, 0), (1u << 12) | (38u << 14), "backward nack");
  check_eq(p.bwd_encode({0, 0, 0}, 0, 0, 0), 0, "backward reset word");
  check(!ori::link_word_bad(7, p.fwd_encode(5, 3, 1)), "a codeword is good");
  check(ori::link_word_bad(7, p.fwd_encode(0, 3, 1) ^ 0x1), "one flip is bad");
  ori::LinkPair h(2, 4, 3, 1);
  check_eq(h.fwd_w(), 12, "hub forward 12 bits");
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
  std::printf("link model self test: %d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
