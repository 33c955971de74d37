// ori_model_axi5_selftest.cpp: self test of the AXI5 poison and data-check model
// (ori_model_axi5.h) against facts worked out by hand from the architecture ("AXI5 poison and
// data check") and the AXI network interface and SI documents: which endpoints carry the
// extensions, the odd parity of known bytes, and the outcome of every combination of the
// per-beat inputs. Prints one line per failure and a summary; exit 1 on any failure.
#include <cstdio>

#include "ori_model_axi5.h"

namespace {

int g_pass = 0;
int g_fail = 0;

void check(bool ok, const char* what) {
  if (ok) {
    ++g_pass;
  } else {
    ++g_fail;
    std::printf("FAIL %s\n", what);
  }
}

}  // namespace

int main() {
  using namespace ori::axi5;
  // Endpoints: edge AXI4 MIs 0-7 and SIs 8-11, 14, 15 on; AXI4-Lite SIs 12, 13 off; the hub
  // off everywhere; out of range off.
  for (int cfg = 0; cfg < 2; ++cfg) {
    for (int r = 0; r < 16; ++r) check(on(cfg, r) == (r != 12 && r != 13), "edge endpoint");
    check(!on(cfg, 16) && !on(cfg, -1), "edge out of range");
  }
  for (int r = 0; r < 16; ++r) check(!on(2, r), "hub endpoint");
  check(!on(3, 0) && !on(-1, 0), "index without AXI");
  // Poison width: one bit per 64 data bits, at least one.
  check(poison_w(32) == 1 && poison_w(64) == 1 && poison_w(128) == 2, "poison width");
  // Odd parity: 0x00 -> 1, 0xFF -> 1, 0x01 -> 0, 0x03 -> 1, 0x80 -> 0.
  check(byte_chk(0x00) == 1 && byte_chk(0xFF) == 1 && byte_chk(0x01) == 0 &&
            byte_chk(0x03) == 1 && byte_chk(0x80) == 0,
        "byte parity");
  check(word_chk(0x0000000000000000ull, 8) == 0xFFu, "word parity zeros");
  check(word_chk(0x0102040810204080ull, 8) == 0x00u, "word parity one bit per byte");
  check(word_chk(0x00000000000001FFull, 4) == 0xDu, "word parity 4 bytes");
  check(word_chk(0xFFFFFFFFFFFFFFFFull, 2) == 0x3u, "word parity 2 bytes");
  // W beat: every combination of the inputs.
  for (int v = 0; v < 32; ++v) {
    const bool mi5 = v & 1, si5 = v & 2, wp = v & 4, ce = v & 8, np = v & 16;
    const WBeat b = w_beat(mi5, si5, wp, ce, np);
    const bool pois = (mi5 && (wp || ce)) || np;
    check(b.poisoned == pois, "w_beat poisoned");
    check(b.mi_event == (mi5 && ce), "w_beat event only with AXI5 at the MI and a bad lane");
    check(b.sub_poison == (pois && si5), "w_beat WPOISON at an AXI5 SI");
    check(b.strb_zero == (pois && !si5), "w_beat WSTRB 0 without AXI5 at the SI");
    check(bresp(si5, pois, 0) == ((pois && !si5) ? 2 : 0), "bresp");
  }
  // R beat: every combination, subordinate RRESP OKAY and EXOKAY.
  for (int resp = 0; resp < 2; ++resp) {
    for (int v = 0; v < 32; ++v) {
      const bool si5 = v & 1, mi5 = v & 2, rp = v & 4, ce = v & 8, np = v & 16;
      const RBeat b = r_beat(si5, mi5, rp, ce, np, resp);
      const bool pois = (si5 && (rp || ce)) || np;
      check(b.poisoned == pois, "r_beat poisoned");
      check(b.si_event == (si5 && ce), "r_beat event only with AXI5 at the SI and a bad lane");
      check(b.rpoison == (pois && mi5), "r_beat RPOISON at an AXI5 MI");
      check(b.rresp == ((pois && !mi5) ? 2 : resp), "r_beat RRESP as received or SLVERR");
    }
  }
  check(addr_local_slverr(true, true) && !addr_local_slverr(false, true) &&
            !addr_local_slverr(true, false) && !addr_local_slverr(false, false),
        "address check");
  std::printf("ori_model_axi5_selftest: %d passed, %d failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
