// ori_model_rel.cpp: expected counter values and error-log captures (ori_model_rel.h).
#include "ori_model_rel.h"

#include <algorithm>

namespace ori {

// ---------------------------------------------------------------------------------------------
// Counts
// ---------------------------------------------------------------------------------------------
bool count_reset(CountModel& m, int cfg) {
  const Model* mdl = model_by_index(cfg);
  if (mdl == nullptr) return false;
  m = CountModel();
  m.cfg = cfg;
  m.n = num_routers(*mdl->cfg);
  m.port.assign(m.n, {});
  m.inj.assign(m.n, {});
  m.ej.assign(m.n, {});
  return true;
}

int count_add(CountModel& m, const Packet& p) {
  const Model* mdl = model_by_index(m.cfg);
  if (mdl == nullptr || p.src < 0 || p.src >= m.n || p.dst < 0 || p.dst >= m.n || p.cls < 0 ||
      p.cls >= kNumClasses || p.flits < 1 || !has_endpoint(*mdl->cfg, p.src)) {
    return -2;
  }
  m.inj[p.src][p.cls] += p.flits;
  int router = p.src;
  int in_port = kPortLocal;
  for (int hops = 1; hops <= m.n; hops++) {
    const int out = route(*mdl->cfg, mdl->tables_or_null(), router, in_port, p.dst);
    if (out < 0) {
      m.route_errors++;
      return -1;
    }
    m.port[router][out].flits += p.flits;
    m.port[router][out].packets++;
    if (out == kPortLocal) {
      m.ej[router][p.cls] += p.flits;
      return hops;
    }
    const int next = neighbor(*mdl->cfg, router, out);
    in_port = neighbor_port(*mdl->cfg, router, out);
    router = next;
  }
  m.route_errors++;
  return -1;
}

Bounds count_bounds(const CountModel& m, int router, int port, long long window, bool lone) {
  Bounds b{0, 0, 0, 0};
  if (router < 0 || router >= m.n || port < 0 || port >= kNumPorts) return b;
  const long long f = m.port[router][port].flits;
  if (f == 0) return b;  // nothing was routed to the port: it is never busy and never stalls
  b.busy_min = f;        // every flit that leaves makes its cycle busy
  if (lone) {
    // Flits back to back, one packet at a time through an idle fabric: the port carries a
    // flit in every busy cycle, and a credit is always there (the credit loop is shorter than
    // every buffer).
    b.busy_max = f;
    b.stall_max = 0;
  } else {
    b.busy_max = std::max(window, f);
    b.stall_max = b.busy_max;
  }
  return b;
}

int count_check(const CountModel& m, int router, int port, long long window, bool lone,
                long long busy, long long flits, long long stall) {
  if (router < 0 || router >= m.n || port < 0 || port >= kNumPorts) return -1;
  const Bounds b = count_bounds(m, router, port, window, lone);
  if (flits != m.port[router][port].flits) return 1;
  if (busy < b.busy_min) return 2;
  if (busy > b.busy_max) return 3;
  if (stall > busy) return 4;
  if (stall > b.stall_max) return 5;
  return 0;
}

// ---------------------------------------------------------------------------------------------
// SECDED
// ---------------------------------------------------------------------------------------------
int secded_chk_w(int k) {
  int r = 2;
  while ((1 << (r - 1)) < k + r) r++;
  return r;
}

static int popcount(uint32_t v) {
  int c = 0;
  for (; v != 0; v &= v - 1) c++;
  return c;
}

uint32_t secded_column(int k, int i) {
  const int r = secded_chk_w(k);
  if (i < 0 || i >= k + r) return 0;
  if (i >= k) return 1u << (i - k);
  // Data bit i: the i-th r-bit value of odd population count >= 3, by count, then value.
  int idx = 0;
  for (int w = 3; w <= r; w += 2) {
    for (uint32_t v = 0; v < (1u << r); v++) {
      if (popcount(v) != w) continue;
      if (idx == i) return v;
      idx++;
    }
  }
  return 0;
}

uint32_t secded_syndrome(int k, const Mask& mask) {
  const int n = k + secded_chk_w(k);
  uint32_t s = 0;
  for (int i = 0; i < n && i < 128; i++) {
    if ((mask[i / 32] >> (i % 32)) & 1u) s ^= secded_column(k, i);
  }
  return s;
}

Decode secded_decode(int k, uint32_t syndrome, int* bit) {
  if (syndrome == 0) return Decode::kNone;
  const int n = k + secded_chk_w(k);
  for (int i = 0; i < n; i++) {
    if (secded_column(k, i) == syndrome) {
      if (bit != nullptr) *bit = i;
      return Decode::kCorrected;
    }
  }
  return Decode::kUncorrectable;
}

int mask_weight(const Mask& m) {
  int w = 0;
  for (uint32_t v : m) w += popcount(v);
  return w;
}

// ---------------------------------------------------------------------------------------------
// Header
// ---------------------------------------------------------------------------------------------
int id_w(int cfg) {
  const Model* mdl = model_by_index(cfg);
  if (mdl == nullptr) return -1;
  const int n = num_routers(*mdl->cfg);
  int w = 0;
  while ((1 << w) < n) w++;
  return w;
}

int hdr_data_w(int cfg) {
  const int w = id_w(cfg);
  return w < 0 ? -1 : 5 + 2 * w;
}

int flit_data_w(int cfg) {
  switch (cfg) {
    case 0:
    case 1: return 64;
    case 2:
    case 3: return 32;
    default: return -1;
  }
}

uint32_t hdr_pack(int cfg, const Header& h) {
  const int w = id_w(cfg);
  const uint32_t m = (1u << w) - 1u;
  uint32_t v = (static_cast<uint32_t>(h.src) & m) | ((static_cast<uint32_t>(h.dst) & m) << w);
  v |= (static_cast<uint32_t>(h.vc) & 3u) << (2 * w);
  v |= (static_cast<uint32_t>(h.poison) & 1u) << (2 * w + 2);
  v |= (static_cast<uint32_t>(h.tail) & 1u) << (2 * w + 3);
  v |= (static_cast<uint32_t>(h.head) & 1u) << (2 * w + 4);
  return v;
}

Header hdr_unpack(int cfg, uint32_t bits) {
  const int w = id_w(cfg);
  const uint32_t m = (1u << w) - 1u;
  Header h;
  h.src = static_cast<int>(bits & m);
  h.dst = static_cast<int>((bits >> w) & m);
  h.vc = static_cast<int>((bits >> (2 * w)) & 3u);
  h.poison = static_cast<int>((bits >> (2 * w + 2)) & 1u);
  h.tail = static_cast<int>((bits >> (2 * w + 3)) & 1u);
  h.head = static_cast<int>((bits >> (2 * w + 4)) & 1u);
  return h;
}

// ---------------------------------------------------------------------------------------------
// Error capture
// ---------------------------------------------------------------------------------------------
bool kind_captures(int kind) { return kind != 0 && kind != 1 && kind != 3; }

ErrExpect err_expect(int cfg, const Header& h, int link_vc, const Mask& hdr_mask,
                     const Mask& pl_mask, bool in_packet) {
  ErrExpect e;
  const int hk = hdr_data_w(cfg);
  const int pk = flit_data_w(cfg);
  if (hk < 0 || pk < 0) return e;
  e.exact = mask_weight(hdr_mask) <= 2 && mask_weight(pl_mask) <= 2;
  const uint32_t sent = hdr_pack(cfg, h);
  const uint32_t data_mask = (1u << hk) - 1u;
  const uint32_t received = sent ^ (hdr_mask[0] & data_mask);
  // Header as stage 2 sees it: corrected, or rebuilt, or as sent when unhit.
  Header seen = h;
  const uint32_t hs = secded_syndrome(hk, hdr_mask);
  int bit = -1;
  switch (secded_decode(hk, hs, &bit)) {
    case Decode::kNone: break;
    case Decode::kCorrected: {
      const uint32_t fixed = (bit < hk) ? (received ^ (1u << bit)) : received;
      seen = hdr_unpack(cfg, fixed);
      e.hdr = {1, hs, link_vc, seen.src, seen.dst};
      break;
    }
    case Decode::kUncorrectable: {
      if (in_packet) {
        // Rebuilt as {head 0, tail 1, poison 1, vc, dst, src} from the arrival registers.
        e.rebuilt = true;
        seen = h;
        seen.head = 0;
        seen.tail = 1;
        seen.poison = 1;
        e.hdr = {2, hs, link_vc, h.src, h.dst};
      } else {
        // Discarded at arrival; the fields are reported as received.
        e.discarded = true;
        const Header r = hdr_unpack(cfg, received);
        e.hdr = {2, hs, link_vc, r.src, r.dst};
      }
      break;
    }
  }
  if (e.discarded) return e;
  e.poisoned = seen.poison != 0;
  const uint32_t ps = secded_syndrome(pk, pl_mask);
  switch (secded_decode(pk, ps, nullptr)) {
    case Decode::kNone: break;
    case Decode::kCorrected: e.pl = {3, ps, link_vc, seen.src, seen.dst}; break;
    case Decode::kUncorrectable:
      // The first port that finds it sets poison and logs it; a poisoned flit is not logged.
      if (!seen.poison) {
        e.pl = {4, ps, link_vc, seen.src, seen.dst};
        e.poisoned = true;
      }
      break;
  }
  return e;
}

bool err_site(int cfg, int router, int port, int* rx_router, int* rx_log_port) {
  const Model* mdl = model_by_index(cfg);
  if (mdl == nullptr || router < 0 || router >= num_routers(*mdl->cfg) || port < 0 ||
      port > kLogPortNi) {
    return false;
  }
  const Config& c = *mdl->cfg;
  if (port == kLogPortNi || port == kPortLocal) {
    if (!has_endpoint(c, router)) return false;
    *rx_router = router;
    *rx_log_port = (port == kLogPortNi) ? kPortLocal : kLogPortNi;
    return true;
  }
  const int nb = neighbor(c, router, port);
  if (nb < 0) return false;
  *rx_router = nb;
  *rx_log_port = neighbor_port(c, router, port);
  return true;
}

bool err_cnt_step(ErrCounter& c, int inc, bool clear_cnt, bool clear_flag) {
  if (clear_cnt) c.value = 0;
  if (clear_flag) c.overflow = false;
  if (inc <= 0) return false;
  const uint32_t before = c.value;
  const uint32_t sum = before + static_cast<uint32_t>(inc);
  c.value = sum >= kErrCntMax ? kErrCntMax : sum;
  if (before >= kErrCntMax || sum < kErrCntMax) return false;
  c.overflow = true;
  return true;
}

}  // namespace ori
