// ori_model_axi5.cpp: AXI5 poison and data-check model (ori_model_axi5.h, doc/model.rst).
#include "ori_model_axi5.h"

namespace ori {
namespace axi5 {

namespace {

constexpr int kRespSlverr = 2;

// Endpoint table of the edge fabric as the architecture gives it ("Configurations and
// parameters"): 1 AXI4 (extensions on), 2 AXI4-Lite.
int edge_kind(int r) {
  if (r < 0 || r >= 16) return 0;
  if (r == 12 || r == 13) return 2;
  return 1;
}

}  // namespace

bool on(int cfg, int router) {
  // The sensor hub (index 2) keeps every interface without the extensions.
  if (cfg == 0 || cfg == 1) return edge_kind(router) == 1;
  return false;
}

int poison_w(int data_w) { return data_w / 64 > 1 ? data_w / 64 : 1; }

uint32_t word_chk(uint64_t word, int n) {
  uint32_t chk = 0;
  for (int i = 0; i < n && i < 8; ++i) {
    chk |= static_cast<uint32_t>(byte_chk(static_cast<uint8_t>(word >> (8 * i)))) << i;
  }
  return chk;
}

WBeat w_beat(bool mi_axi5, bool si_axi5, bool wpoison, bool chk_err, bool net_poison) {
  WBeat b{};
  // Without the extensions at the MI neither WPOISON nor WDATACHK is looked at.
  const bool mi_poison = mi_axi5 && (wpoison || chk_err);
  b.poisoned = mi_poison || net_poison;
  b.mi_event = mi_axi5 && chk_err;
  b.sub_poison = b.poisoned && si_axi5;
  b.strb_zero = b.poisoned && !si_axi5;
  return b;
}

int bresp(bool si_axi5, bool any_poisoned, int sub_bresp) {
  if (!si_axi5 && any_poisoned) return kRespSlverr;
  return sub_bresp;
}

RBeat r_beat(bool si_axi5, bool mi_axi5, bool rpoison, bool chk_err, bool net_poison,
             int sub_rresp) {
  RBeat b{};
  const bool si_poison = si_axi5 && (rpoison || chk_err);
  b.poisoned = si_poison || net_poison;
  b.si_event = si_axi5 && chk_err;
  b.rpoison = b.poisoned && mi_axi5;
  b.rresp = (b.poisoned && !mi_axi5) ? kRespSlverr : sub_rresp;
  return b;
}

bool addr_local_slverr(bool mi_axi5, bool chk_err) { return mi_axi5 && chk_err; }

}  // namespace axi5
}  // namespace ori
