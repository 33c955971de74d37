// ori_model_rel_dpi.cpp: DPI-C functions of the counter and error-capture model (C++ reference
// model document, "Counters" and "Error capture"; imports in dv/common/ori_model_rel_dpi_pkg.sv).
// Compile together with ori_model.cpp and ori_model_rel.cpp. One packet list per simulation
// (a static count model); the last error expectation is kept for ori_model_err_field.
#include "ori_model_rel.h"

namespace {

ori::CountModel g_counts;
ori::ErrExpect g_err;

ori::Mask mask_of(int m0, int m1, int m2, int m3) {
  return {static_cast<uint32_t>(m0), static_cast<uint32_t>(m1), static_cast<uint32_t>(m2),
          static_cast<uint32_t>(m3)};
}

}  // namespace

extern "C" {

// Empty packet list for configuration cfg: 0, or -1 for a bad index.
int ori_model_cnt_reset(int cfg) { return ori::count_reset(g_counts, cfg) ? 0 : -1; }

// Add a packet; routers on its path, -1 route error (injected, never ejected), -2 bad args.
int ori_model_cnt_add(int src, int dst, int cls, int flits) {
  return ori::count_add(g_counts, ori::Packet{src, dst, cls, flits});
}

// Flits (what 0) or packets (what 1) that leave router's output port; -1 out of range.
int ori_model_cnt_port(int router, int port, int what) {
  if (router < 0 || router >= g_counts.n || port < 0 || port >= ori::kNumPorts) return -1;
  const ori::PortCounts& p = g_counts.port[router][port];
  return static_cast<int>(what == 0 ? p.flits : p.packets);
}

// NI flit-port count of router: dir 0 injected, 1 ejected, per class; -1 out of range.
int ori_model_cnt_ni(int router, int dir, int cls) {
  if (router < 0 || router >= g_counts.n || cls < 0 || cls >= ori::kNumClasses) return -1;
  if (dir == 0) return static_cast<int>(g_counts.inj[router][cls]);
  if (dir == 1) return static_cast<int>(g_counts.ej[router][cls]);
  return -1;
}

// Packets of the list that met a route error.
int ori_model_cnt_route_errors() { return static_cast<int>(g_counts.route_errors); }

// Bound of a port's counters over window counted cycles: which 0 busy min, 1 busy max,
// 2 stall min, 3 stall max; lone: packets sent one at a time, flits back to back.
int ori_model_cnt_bound(int router, int port, int window, int lone, int which) {
  const ori::Bounds b = ori::count_bounds(g_counts, router, port, window, lone != 0);
  switch (which) {
    case 0: return static_cast<int>(b.busy_min);
    case 1: return static_cast<int>(b.busy_max);
    case 2: return static_cast<int>(b.stall_min);
    case 3: return static_cast<int>(b.stall_max);
    default: return -1;
  }
}

// 0 when the measured counters meet the model; else the rule number of ori::count_check.
int ori_model_cnt_check(int router, int port, int window, int lone, int busy, int flits,
                        int stall) {
  return ori::count_check(g_counts, router, port, window, lone != 0,
                          static_cast<unsigned>(busy), static_cast<unsigned>(flits),
                          static_cast<unsigned>(stall));
}

// Expected events of a flit {head, tail, poison, vc, dst, src} of VC link_vc hit by the masks
// (codeword bit i = bit i % 32 of word i / 32); in_packet: not the first flit of its packet at
// that input. 0, or -1 for a bad configuration. Fields: ori_model_err_field.
int ori_model_err_expect(int cfg, int head, int tail, int poison, int vc, int dst, int src,
                         int link_vc, int hdr_mask, int pl0, int pl1, int pl2, int pl3,
                         int in_packet) {
  if (ori::hdr_data_w(cfg) < 0) return -1;
  const ori::Header h{head, tail, poison, vc, dst, src};
  g_err = ori::err_expect(cfg, h, link_vc, mask_of(hdr_mask, 0, 0, 0), mask_of(pl0, pl1, pl2, pl3),
                          in_packet != 0);
  return 0;
}

// Field of the last expectation: 0..4 header event {kind, syndrome, vc, src, dst}, 5..9 the
// payload event, 10 discarded, 11 rebuilt, 12 poisoned, 13 exact, 14 header event captures,
// 15 payload event captures; -1 for another field.
int ori_model_err_field(int field) {
  const ori::ErrEvent* ev = (field < 5) ? &g_err.hdr : &g_err.pl;
  switch (field) {
    case 0:
    case 5: return ev->kind;
    case 1:
    case 6: return static_cast<int>(ev->syndrome);
    case 2:
    case 7: return ev->vc;
    case 3:
    case 8: return ev->src;
    case 4:
    case 9: return ev->dst;
    case 10: return g_err.discarded;
    case 11: return g_err.rebuilt;
    case 12: return g_err.poisoned;
    case 13: return g_err.exact;
    case 14: return ori::kind_captures(g_err.hdr.kind);
    case 15: return ori::kind_captures(g_err.pl.kind);
    default: return -1;
  }
}

// Router (which 0) or log port (which 1) that checks flits injected at (router, port: 0..4
// output port, 5 NI injection port); -1 when the port is absent.
int ori_model_err_site(int cfg, int router, int port, int which) {
  int rx = -1;
  int lp = -1;
  if (!ori::err_site(cfg, router, port, &rx, &lp)) return -1;
  return which == 0 ? rx : (which == 1 ? lp : -1);
}

// SECDED over k data bits: syndrome of a codeword mask; decode of a syndrome (0 none,
// 1 corrected, 2 uncorrectable); codeword width k + r.
int ori_model_secded_syndrome(int k, int m0, int m1, int m2, int m3) {
  if (k < 1 || k > 120) return -1;
  return static_cast<int>(ori::secded_syndrome(k, mask_of(m0, m1, m2, m3)));
}

int ori_model_secded_decode(int k, int syndrome) {
  if (k < 1 || k > 120) return -1;
  switch (ori::secded_decode(k, static_cast<uint32_t>(syndrome), nullptr)) {
    case ori::Decode::kNone: return 0;
    case ori::Decode::kCorrected: return 1;
    default: return 2;
  }
}

int ori_model_codeword_w(int k) {
  if (k < 1 || k > 120) return -1;
  return k + ori::secded_chk_w(k);
}

// One cycle of an error-log counter (ori::err_cnt_step): value (16 bits) and flag (the
// counter-overflow flag as this counter sets it) before the cycle; returns the value after it
// in bits 15:0, the flag after it in bit 16 and, in bit 17, whether this cycle's events set
// the flag. -1 for an argument out of range.
int ori_model_err_cnt_step(int value, int flag, int inc, int clear_cnt, int clear_flag) {
  if (value < 0 || value > static_cast<int>(ori::kErrCntMax) || inc < 0 || inc > 2) return -1;
  ori::ErrCounter c;
  c.value = static_cast<uint32_t>(value);
  c.overflow = flag != 0;
  const bool set = ori::err_cnt_step(c, inc, clear_cnt != 0, clear_flag != 0);
  return static_cast<int>(c.value) | (c.overflow ? (1 << 16) : 0) | (set ? (1 << 17) : 0);
}

}  // extern "C"
