// ori_model_axi5_dpi.cpp: DPI-C functions of the AXI5 poison and data-check model
// (ori_model_axi5.h; imports in dv/common/ori_model_axi5_dpi_pkg.sv). Compile together with
// ori_model_axi5.cpp. Flags are passed as int (0 false, nonzero true).
#include <cstdint>

#include "ori_model_axi5.h"

extern "C" {

int ori_model_axi5_on(int cfg, int router) { return ori::axi5::on(cfg, router) ? 1 : 0; }

int ori_model_axi5_poison_w(int data_w) { return ori::axi5::poison_w(data_w); }

// Check bits of the low n (1..8) bytes of word; -1 for n out of range.
int ori_model_axi5_chk(int64_t word, int n) {
  if (n < 1 || n > 8) return -1;
  return static_cast<int>(ori::axi5::word_chk(static_cast<uint64_t>(word), n));
}

// bit 0 poisoned in the network, 1 MI event, 2 WPOISON at the subordinate, 3 WSTRB 0 there.
int ori_model_axi5_w_beat(int mi_axi5, int si_axi5, int wpoison, int chk_err, int net_poison) {
  const ori::axi5::WBeat b =
      ori::axi5::w_beat(mi_axi5 != 0, si_axi5 != 0, wpoison != 0, chk_err != 0, net_poison != 0);
  return (b.poisoned ? 1 : 0) | (b.mi_event ? 2 : 0) | (b.sub_poison ? 4 : 0) |
         (b.strb_zero ? 8 : 0);
}

int ori_model_axi5_bresp(int si_axi5, int any_poisoned, int sub_bresp) {
  return ori::axi5::bresp(si_axi5 != 0, any_poisoned != 0, sub_bresp & 3);
}

// bits 1:0 RRESP at the manager, 2 RPOISON there, 3 SI event, 4 poisoned in the network.
int ori_model_axi5_r_beat(int si_axi5, int mi_axi5, int rpoison, int chk_err, int net_poison,
                          int sub_rresp) {
  const ori::axi5::RBeat b = ori::axi5::r_beat(si_axi5 != 0, mi_axi5 != 0, rpoison != 0,
                                               chk_err != 0, net_poison != 0, sub_rresp & 3);
  return (b.rresp & 3) | (b.rpoison ? 4 : 0) | (b.si_event ? 8 : 0) | (b.poisoned ? 16 : 0);
}

int ori_model_axi5_addr_slverr(int mi_axi5, int chk_err) {
  return ori::axi5::addr_local_slverr(mi_axi5 != 0, chk_err != 0) ? 1 : 0;
}

}  // extern "C"
