// ori_model_axi_dpi.cpp: DPI-C functions of the AXI network interface model (doc/model.rst,
// "AXI network interfaces"; imports in dv/common/ori_model_axi_dpi_pkg.sv). Compile together
// with ori_model_axi.cpp. Every function returns -1 for an argument out of range. Each
// configuration index has one programmable address map, at its reset values until changed.
#include <cstddef>
#include <cstdint>
#include <vector>

#include "ori_model_axi.h"

namespace {

const ori::axi::AxiConfig* cfg_of(int cfg) { return ori::axi::axi_config(cfg); }

bool region_ok(int idx) { return idx >= 0 && idx < ori::axi::kNumRegions; }

// MI response trackers, one per handle (one per MI under test).
std::vector<ori::axi::MiTracker>& trackers() {
  static std::vector<ori::axi::MiTracker> list;
  return list;
}

ori::axi::MiTracker* tracker(int h) {
  if (h < 0 || h >= static_cast<int>(trackers().size())) return nullptr;
  return &trackers()[h];
}

bool slot_ok(int s) { return s >= 0 && s < ori::axi::kNumSlots; }

}  // namespace

extern "C" {

int ori_model_axi_reset_map(int cfg) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr) return -1;
  ori::axi::dpi_map(cfg).reset(*c);
  return 0;
}

// Region idx from byte addresses, as the driver's ori_noc_set_region takes them: the pages of
// base and limit (address bits 12 and up, within the configuration's page width) are stored.
int ori_model_axi_set_region(int cfg, int idx, int64_t base, int64_t limit, int dest,
                             int enable) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr || !region_ok(idx)) return -1;
  const uint64_t page_mask = (1ull << (c->addr_w - ori::axi::kPageShift)) - 1;
  ori::axi::Region& r = ori::axi::dpi_map(cfg).region[idx];
  r.base = (static_cast<uint64_t>(base) >> ori::axi::kPageShift) & page_mask;
  r.limit = (static_cast<uint64_t>(limit) >> ori::axi::kPageShift) & page_mask;
  r.dest = dest;
  r.enable = enable != 0;
  return 0;
}

// field: 0 first byte (base page * 4096), 1 last byte (limit page * 4096 + 4095), 2 dest,
// 3 enable, 4 base page, 5 limit page (the node register values).
int64_t ori_model_axi_region(int cfg, int idx, int field) {
  if (cfg_of(cfg) == nullptr || !region_ok(idx)) return -1;
  const ori::axi::Region& r = ori::axi::dpi_map(cfg).region[idx];
  const int sh = ori::axi::kPageShift;
  switch (field) {
    case 0: return static_cast<int64_t>(r.base << sh);
    case 1: return static_cast<int64_t>((r.limit << sh) | ((1ull << sh) - 1));
    case 2: return r.dest;
    case 3: return r.enable ? 1 : 0;
    case 4: return static_cast<int64_t>(r.base);
    case 5: return static_cast<int64_t>(r.limit);
    default: return -1;
  }
}

// Index of the matching region, -2 on a miss.
int ori_model_axi_match(int cfg, int64_t addr) {
  if (cfg_of(cfg) == nullptr) return -1;
  const int r = ori::axi::dpi_map(cfg).match(static_cast<uint64_t>(addr));
  return r < 0 ? -2 : r;
}

int ori_model_axi_burst_legal(int cfg, int64_t addr, int len, int size, int burst, int lite) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr) return -1;
  return ori::axi::burst_legal(*c, static_cast<uint64_t>(addr), len, size, burst, lite != 0) ? 1
                                                                                              : 0;
}

int ori_model_axi_expect(int cfg, int64_t addr, int len, int size, int burst, int lite) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr) return -1;
  return ori::axi::expect(*c, ori::axi::dpi_map(cfg), static_cast<uint64_t>(addr), len, size,
                          burst, lite != 0);
}

int ori_model_axi_req_flits(int cfg, int is_aw) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  return c == nullptr ? -1 : ori::axi::req_flits(*c, is_aw != 0);
}

int ori_model_axi_w_flits(int cfg, int beats, int partial) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr || beats < 1 || beats > 16) return -1;
  return ori::axi::w_flits(*c, beats, partial != 0);
}

// MI response tracker (ori_model_axi.h, MiTracker). ori_model_axi_mi_new returns a handle.
int ori_model_axi_mi_new() {
  trackers().emplace_back();
  return static_cast<int>(trackers().size()) - 1;
}

int ori_model_axi_mi_reset(int h) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr) return -1;
  t->reset();
  return 0;
}

int ori_model_axi_mi_issue(int h, int is_read, int tag, int slot, int epoch, int beats) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr || !slot_ok(slot) || tag < 0 || tag > 15 || beats < 1 || beats > 16) return -1;
  return t->issue(is_read != 0, tag, slot, epoch, beats);
}

int ori_model_axi_mi_response(int h, int is_read, int tag, int slot, int epoch, int beats,
                              int last, int first) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr || first < 0 || first > 15) return -1;
  return t->response(is_read != 0, tag, slot, epoch, beats, last != 0, first);
}

int ori_model_axi_mi_timeout(int h, int slot, int epoch) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr || !slot_ok(slot)) return -1;
  return t->timeout(slot, epoch);
}

// k-th slot declared lost by the last response, oldest first; -1 past the end.
int ori_model_axi_mi_lost(int h, int k) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr || k < 0 || k >= static_cast<int>(t->lost().size())) return -1;
  return t->lost()[static_cast<std::size_t>(k)];
}

// field: 0 busy, 1 outcome (0 open, 1 done, 2 lost, 3 timed out), 2 SLVERR fill beats of the
// last completion, 3 R beats delivered, 4 epoch, 5 epoch the next request must carry (-1
// unknown), 6 SLVERR beats placed before the last R packet taken (lost earlier packets: up to
// its first), 7 the last R packet taken was drained (1: first below the delivered beats or
// past len; its beats are not delivered).
int ori_model_axi_mi_slot(int h, int slot, int field) {
  ori::axi::MiTracker* t = tracker(h);
  if (t == nullptr || !slot_ok(slot)) return -1;
  const ori::axi::MiTracker::Slot& x = t->slot(slot);
  switch (field) {
    case 0: return x.busy ? 1 : 0;
    case 1: return x.outcome;
    case 2: return x.fill;
    case 3: return x.delivered;
    case 4: return x.epoch;
    case 5: return t->expected_epoch(slot);
    case 6: return x.pad;
    case 7: return x.drained ? 1 : 0;
    default: return -1;
  }
}

int ori_model_axi_r_flits(int cfg, int beats) {
  const ori::axi::AxiConfig* c = cfg_of(cfg);
  if (c == nullptr || beats < 1 || beats > 16) return -1;
  return ori::axi::r_flits(*c, beats);
}

}  // extern "C"
