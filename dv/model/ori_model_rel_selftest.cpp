// ori_model_rel_selftest.cpp: self test of the counter and error-capture model.
//
// Checks against facts worked out by hand from the specifications (routes of single packets
// and the counts they give, bounds, the first columns of the parity-check matrix, syndromes
// and event fields of hand-picked masks), and the parity-check matrix column by column
// against the NumPy reference (dv/model/secded_ref.py, its build_h), whose columns make
// writes to the file given as the first argument. Prints "N passed, N failed"; exit 1 on
// failure, also when the column file is missing or malformed.
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>

#include "ori_model_rel.h"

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

void test_counts() {
  ori::CountModel m;
  check(ori::count_reset(m, 0), "reset edge XY");
  // Edge XY, router 0 to 15 (corner to corner): East to 1, 2, 3, then North to 7, 11, 15.
  check_eq(ori::count_add(m, {0, 15, 2, 4}), 7, "0 to 15: 7 routers");
  check_eq(m.port[0][ori::kPortEast].flits, 4, "0.East");
  check_eq(m.port[3][ori::kPortNorth].flits, 4, "3.North");
  check_eq(m.port[3][ori::kPortEast].flits, 0, "3.East unused");
  check_eq(m.port[11][ori::kPortNorth].flits, 4, "11.North");
  check_eq(m.port[15][ori::kPortLocal].flits, 4, "15.Local (ejection)");
  check_eq(m.inj[0][2], 4, "NI 0 injected, class 2");
  check_eq(m.ej[15][2], 4, "NI 15 ejected, class 2");
  check_eq(m.ej[15][0], 0, "NI 15 class 0 untouched");
  // A second packet on part of the path adds.
  check_eq(ori::count_add(m, {1, 3, 0, 3}), 3, "1 to 3");
  check_eq(m.port[1][ori::kPortEast].flits, 7, "1.East carries both");
  check_eq(m.port[1][ori::kPortEast].packets, 2, "1.East two packets");
  check_eq(m.port[3][ori::kPortLocal].flits, 3, "3.Local");
  check_eq(ori::count_add(m, {2, 2, 0, 1}), -1, "to its own router: route error");
  check_eq(m.inj[2][0], 1, "route error: injected");
  check_eq(m.port[2][ori::kPortLocal].flits, 0, "route error: never leaves");
  check_eq(m.route_errors, 1, "one route error");
  check_eq(ori::count_add(m, {0, 16, 0, 1}), -2, "destination beyond the routers");
  check_eq(ori::count_add(m, {0, 1, 3, 1}), -2, "class 3");
  check_eq(ori::count_add(m, {0, 1, 0, 0}), -2, "no flits");

  // Edge YX, 0 to 15: North first.
  check(ori::count_reset(m, 1), "reset edge YX");
  check_eq(ori::count_add(m, {0, 15, 1, 5}), 7, "YX 0 to 15");
  check_eq(m.port[0][ori::kPortNorth].flits, 5, "YX 0.North");
  check_eq(m.port[12][ori::kPortEast].flits, 5, "YX 12.East");
  check_eq(m.port[0][ori::kPortEast].flits, 0, "YX 0.East unused");

  // Hub: 1 to 3 goes West through router 0 (model document, "Sensor-hub tables").
  check(ori::count_reset(m, 2), "reset hub");
  check_eq(ori::count_add(m, {1, 3, 2, 3}), 3, "hub 1 to 3");
  check_eq(m.port[1][ori::kPortWest].flits, 3, "hub 1.West");
  check_eq(m.port[0][ori::kPortWest].flits, 3, "hub 0.West");
  check_eq(m.port[3][ori::kPortLocal].flits, 3, "hub 3.Local");
  // 5 to 6 goes through 4 (5.West, 4.North).
  check_eq(ori::count_add(m, {5, 6, 0, 2}), 3, "hub 5 to 6");
  check_eq(m.port[5][ori::kPortWest].flits, 2, "hub 5.West");
  check_eq(m.port[4][ori::kPortNorth].flits, 2, "hub 4.North");
  check_eq(ori::count_add(m, {1, 4, 0, 1}), -1, "hub to router 4 (no endpoint): route error");
  check_eq(ori::count_add(m, {0, 3, 0, 1}), -2, "hub source 0 has no endpoint");

  // Bounds.
  ori::Bounds b = ori::count_bounds(m, 1, ori::kPortWest, 1000, true);
  check_eq(b.busy_min * 1000 + b.busy_max * 100 + b.stall_max, 3300, "lone: busy = flits");
  b = ori::count_bounds(m, 1, ori::kPortWest, 1000, false);
  check_eq(b.busy_min, 3, "loaded: busy >= flits");
  check_eq(b.busy_max, 1000, "loaded: busy <= window");
  b = ori::count_bounds(m, 1, ori::kPortEast, 1000, false);
  check_eq(b.busy_max + b.stall_max, 0, "unused port: never busy");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, true, 3, 3, 0), 0, "check: exact");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, true, 3, 2, 0), 1, "check: flits");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, false, 2, 3, 0), 2, "check: busy low");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, true, 4, 3, 0), 3, "check: busy high");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, false, 5, 3, 6), 4, "check: stall > busy");
  check_eq(ori::count_check(m, 1, ori::kPortWest, 100, true, 3, 3, 1), 5, "check: lone stall");
  check_eq(ori::count_check(m, 1, ori::kPortEast, 100, false, 1, 0, 0), 3, "check: unused busy");
}

// Columns of the NumPy matrix, one line per width: "k c0 c1 ...".
void test_numpy(const char* path) {
  std::ifstream in(path == nullptr ? "" : path);
  check(in.good(), std::string("NumPy column file readable: ") + (path ? path : "(none)"));
  std::string line;
  int widths = 0;
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    int k = 0;
    if (!(ls >> k)) continue;
    widths++;
    const int n = k + ori::secded_chk_w(k);
    int i = 0;
    long long col = 0;
    int diff = 0;
    while (ls >> col) {
      if (i >= n || static_cast<uint32_t>(col) != ori::secded_column(k, i)) diff++;
      i++;
    }
    check_eq(i, n, "k=" + std::to_string(k) + ": NumPy gives every column");
    check_eq(diff, 0, "k=" + std::to_string(k) + ": columns equal the NumPy matrix");
  }
  check_eq(widths, 4, "NumPy columns of four widths (11, 13, 32, 64)");
}

void test_secded() {
  check_eq(ori::secded_chk_w(13), 6, "(19,13)");
  check_eq(ori::secded_chk_w(11), 5, "(16,11)");
  check_eq(ori::secded_chk_w(64), 8, "(72,64)");
  check_eq(ori::secded_chk_w(32), 7, "(39,32)");
  // Weight-3 values of 6 bits in ascending order: 7, 11, 13, 14, 19, 21, 22, 25, 26, 28, 35,
  // 37, 38 (13 values for 13 data bits).
  check_eq(ori::secded_column(13, 0), 7, "k=13 column 0");
  check_eq(ori::secded_column(13, 3), 14, "k=13 column 3");
  check_eq(ori::secded_column(13, 12), 38, "k=13 column 12");
  check_eq(ori::secded_column(13, 13), 1, "k=13 check bit 0");
  check_eq(ori::secded_column(13, 18), 32, "k=13 check bit 5");
  // k=11, r=5: ten weight-3 values (7 .. 28), then weight 5 (31).
  check_eq(ori::secded_column(11, 9), 28, "k=11 column 9");
  check_eq(ori::secded_column(11, 10), 31, "k=11 column 10: weight 5");
  // Every single error corrected at its bit, every double error uncorrectable.
  for (int k : {11, 13, 32, 64}) {
    const int n = k + ori::secded_chk_w(k);
    int bad1 = 0;
    int bad2 = 0;
    for (int i = 0; i < n; i++) {
      ori::Mask m{};
      m[i / 32] |= 1u << (i % 32);
      int bit = -1;
      if (ori::secded_decode(k, ori::secded_syndrome(k, m), &bit) != ori::Decode::kCorrected ||
          bit != i) {
        bad1++;
      }
      for (int j = i + 1; j < n; j++) {
        ori::Mask m2 = m;
        m2[j / 32] |= 1u << (j % 32);
        if (ori::secded_decode(k, ori::secded_syndrome(k, m2), nullptr) !=
            ori::Decode::kUncorrectable) {
          bad2++;
        }
      }
    }
    check_eq(bad1, 0, "k=" + std::to_string(k) + ": every single error corrected");
    check_eq(bad2, 0, "k=" + std::to_string(k) + ": every double error uncorrectable");
  }
}

void test_capture() {
  // Edge: header {head 1, tail 0, poison 0, vc 2, dst 15, src 0} = src[3:0], dst[7:4],
  // vc[9:8], poison 10, tail 11, head 12.
  const ori::Header h{1, 0, 0, 2, 15, 0};
  check_eq(ori::hdr_pack(0, h), 0x10F0 | 0x200, "header bits");
  ori::Mask none{};
  ori::Mask b0{1u, 0, 0, 0};
  ori::Mask b01{3u, 0, 0, 0};
  ori::ErrExpect e = ori::err_expect(0, h, 2, b0, none, false);
  check_eq(e.hdr.kind, 1, "header bit 0: corrected");
  check_eq(e.hdr.syndrome, 7, "header bit 0: syndrome = column 0");
  check_eq(e.hdr.src, 0, "corrected SrcID");
  check_eq(e.pl.kind, 0, "no payload event");
  check(!ori::kind_captures(e.hdr.kind), "corrected does not capture");
  e = ori::err_expect(0, h, 2, b01, none, false);
  check_eq(e.hdr.kind, 2, "header bits 0, 1: uncorrectable");
  check_eq(e.hdr.syndrome, 7 ^ 11, "syndrome 7 ^ 11");
  check_eq(e.hdr.src, 3, "head flit: SrcID as received");
  check_eq(e.hdr.dst, 15, "head flit: DestID as received");
  check_eq(e.hdr.vc, 2, "VC from the link");
  check(e.discarded && !e.rebuilt, "head flit discarded");
  check(ori::kind_captures(e.hdr.kind), "uncorrectable captures");
  ori::Mask pl01{3u, 0, 0, 0};
  e = ori::err_expect(0, h, 2, b01, pl01, false);
  check_eq(e.pl.kind, 0, "discarded flit: no payload event");
  const ori::Header body{0, 0, 0, 2, 15, 0};
  e = ori::err_expect(0, body, 2, b01, pl01, true);
  check(e.rebuilt && !e.discarded && e.poisoned, "body flit: rebuilt poisoned tail");
  check_eq(e.hdr.src * 100 + e.hdr.dst, 15, "rebuilt: fields of the arrival registers");
  check_eq(e.pl.kind, 0, "rebuilt tail is poisoned: payload not logged");
  e = ori::err_expect(0, h, 2, none, pl01, false);
  check_eq(e.pl.kind, 4, "payload bits 0, 1: uncorrectable");
  check_eq(e.pl.syndrome, 7 ^ 11, "payload syndrome (r = 8: 7, 11, ...)");
  check_eq(e.pl.dst, 15, "payload event DestID");
  check(e.poisoned, "poison set");
  const ori::Header poisoned{1, 0, 1, 2, 15, 0};
  e = ori::err_expect(0, poisoned, 2, none, pl01, false);
  check_eq(e.pl.kind, 0, "already poisoned: not logged again");
  ori::Mask chk7{0, 0, 0x80u, 0};  // codeword bit 71: check bit 7
  e = ori::err_expect(0, h, 2, none, chk7, false);
  check_eq(e.pl.kind, 3, "payload check bit 7: corrected");
  check_eq(e.pl.syndrome, 0x80, "syndrome of check bit 7");
  // Header bit 1 (src bit 1) and payload bit 0 together: two events.
  ori::Mask hb1{2u, 0, 0, 0};
  e = ori::err_expect(0, h, 2, hb1, b0, false);
  check_eq(e.hdr.kind * 10 + e.pl.kind, 13, "header and payload corrected together");
  // Hub: header of 11 bits (ids of 3 bits), mask on the head bit (bit 10).
  const ori::Header hh{1, 1, 0, 0, 6, 1};
  ori::Mask hb10{1u << 10, 0, 0, 0};
  e = ori::err_expect(2, hh, 0, hb10, none, false);
  check_eq(e.hdr.kind, 1, "hub head bit: corrected");
  check_eq(e.hdr.syndrome, 31, "hub column 10 (weight 5)");
  ori::Mask w3{7u, 0, 0, 0};
  e = ori::err_expect(2, hh, 0, w3, none, false);
  check(!e.exact, "three-bit mask marked inexact");

  int rx = -1;
  int lp = -1;
  check(ori::err_site(0, 5, ori::kPortEast, &rx, &lp) && rx == 6 && lp == ori::kPortWest,
        "edge 5.East is checked at 6.West");
  check(ori::err_site(0, 5, ori::kPortLocal, &rx, &lp) && rx == 5 && lp == 5,
        "edge 5.Local is checked at NI 5");
  check(ori::err_site(0, 5, 5, &rx, &lp) && rx == 5 && lp == ori::kPortLocal,
        "NI injection 5 is checked at 5.Local");
  check(!ori::err_site(0, 0, ori::kPortWest, &rx, &lp), "edge 0 has no West");
  check(ori::err_site(2, 0, ori::kPortSouth, &rx, &lp) && rx == 4 && lp == ori::kPortWest,
        "hub bridge 0.South is checked at 4.West");
  check(!ori::err_site(2, 4, 5, &rx, &lp), "hub router 4 has no NI");
}

// Error-log counters: 16 bits, saturating, the counter-overflow flag set by the event that
// brings a counter to 0xFFFF (not by later events at 0xFFFF), cleared only by its
// write-1-to-clear, which loses to a set in the same cycle, kept by a counter clear.
void test_err_counter() {
  ori::ErrCounter c;
  check(!ori::err_cnt_step(c, 1, false, false) && c.value == 1 && !c.overflow, "one event");
  c.value = 0xFFFD;
  check(!ori::err_cnt_step(c, 1, false, false) && c.value == 0xFFFE && !c.overflow,
        "0xFFFD + 1: no flag");
  check(ori::err_cnt_step(c, 1, false, false) && c.value == 0xFFFF && c.overflow,
        "0xFFFE + 1 reaches 0xFFFF: flag");
  check(!ori::err_cnt_step(c, 0, false, true) && c.value == 0xFFFF && !c.overflow,
        "flag cleared, value kept");
  check(!ori::err_cnt_step(c, 1, false, false) && c.value == 0xFFFF && !c.overflow,
        "event at 0xFFFF: no wrap, the flag not set again");
  c.overflow = true;
  c.value = 0xFFFE;
  check(ori::err_cnt_step(c, 1, false, true) && c.value == 0xFFFF && c.overflow,
        "the flag's clear loses to a set in the same cycle");
  check(!ori::err_cnt_step(c, 0, true, false) && c.value == 0 && c.overflow,
        "counter clear keeps the flag");
  c.value = 0xFFFD;
  c.overflow = false;
  check(ori::err_cnt_step(c, 2, false, false) && c.value == 0xFFFF && c.overflow,
        "two events from 0xFFFD reach 0xFFFF");
  c.value = 0xFFFC;
  c.overflow = false;
  check(!ori::err_cnt_step(c, 2, false, false) && c.value == 0xFFFE && !c.overflow,
        "two events from 0xFFFC stay below");
  c.value = 0x1234;
  check(!ori::err_cnt_step(c, 2, true, false) && c.value == 2, "events of a clear cycle count");
}

}  // namespace

int main(int argc, char** argv) {
  test_counts();
  test_secded();
  test_numpy(argc > 1 ? argv[1] : nullptr);
  test_capture();
  test_err_counter();
  std::printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
