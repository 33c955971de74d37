// ori_model_axi5.h: reference model of the AXI5 poison and data-check extensions of the AXI
// network interfaces (architecture, "AXI5 poison and data check"; AXI network interface and
// SI specifications; reliability specification): which interfaces carry them, the check bits
// of a data or address word (odd parity per byte, every byte lane whatever the strobes), the
// poison width, and the expected outcome per beat and per request: what a beat carries in
// the network, what the subordinate or the manager receives, the response code and which NI
// raises an error event.
//
// Written from the specifications, never from the RTL. Configuration indices as in
// ori_model.h: 0 edge XY, 1 edge YX, 2 sensor hub (3, the test ring, has no AXI interfaces).
#ifndef ORI_MODEL_AXI5_H
#define ORI_MODEL_AXI5_H

#include <cstdint>

namespace ori {
namespace axi5 {

// AXI5 extensions at the endpoint of router r: on at the edge fabric's AXI4 interfaces (MIs at
// routers 0-7, SIs at routers 8-11, 14, 15), off at its AXI4-Lite SIs (12, 13) and everywhere
// on the sensor hub. false for an index or router out of range or without an endpoint.
bool on(int cfg, int router);

// WPOISON and RPOISON width: one bit per 64 data bits, at least one.
int poison_w(int data_w);

// Odd-parity check bit of one byte: the byte and its bit together have odd weight.
inline int byte_chk(uint8_t b) {
  int w = 0;
  for (int i = 0; i < 8; ++i) w += (b >> i) & 1;
  return (w & 1) ? 0 : 1;
}

// Check bits of the low n bytes (n <= 8) of word: bit i is the check bit of byte i.
uint32_t word_chk(uint64_t word, int n);

// One W beat (manager -> MI -> network -> SI -> subordinate).
//   mi_axi5, si_axi5: extensions at the MI and the SI;
//   wpoison: the manager drove WPOISON (any bit) on the beat;
//   chk_err: a WDATACHK bit of the beat was wrong at the MI;
//   net_poison: the beat's flit became poisoned in the network (uncorrectable payload).
struct WBeat {
  bool poisoned;   // the beat travels poisoned in the network
  bool mi_event;   // data-check error event at the MI (counted, captured)
  bool sub_poison; // the subordinate sees WPOISON on the beat (data and strobes as sent)
  bool strb_zero;  // the subordinate sees the beat with WSTRB 0
};
WBeat w_beat(bool mi_axi5, bool si_axi5, bool wpoison, bool chk_err, bool net_poison);

// BRESP at the manager of a write that reached its subordinate: with the extensions at the SI
// the subordinate's; without them SLVERR when a beat travelled poisoned, else the
// subordinate's.
int bresp(bool si_axi5, bool any_poisoned, int sub_bresp);

// One R beat (subordinate -> SI -> network -> MI -> manager).
//   rpoison: the subordinate drove RPOISON; chk_err: an RDATACHK bit was wrong at the SI;
//   net_poison as above; sub_rresp: RRESP as the subordinate drove it.
struct RBeat {
  bool poisoned;  // the beat travels poisoned in the network
  bool si_event;  // data-check error event at the SI
  bool rpoison;   // the manager sees RPOISON on the beat
  int rresp;      // RRESP at the manager
};
RBeat r_beat(bool si_axi5, bool mi_axi5, bool rpoison, bool chk_err, bool net_poison,
             int sub_rresp);

// A request whose AxADDRCHK failed at the MI: true when the MI answers it SLVERR locally
// (never entering the network, logged), which it does with the extensions on; false when the
// check bits are not looked at (extensions off).
bool addr_local_slverr(bool mi_axi5, bool chk_err);

}  // namespace axi5
}  // namespace ori

#endif  // ORI_MODEL_AXI5_H
