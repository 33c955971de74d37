// ori_model_axi.cpp: AXI network interface model (ori_model_axi.h, doc/model.rst).
#include "ori_model_axi.h"

#include <cstddef>
#include <vector>

namespace ori {
namespace axi {

namespace {

// Edge-compute fabric: region i (0..7) maps 256 MiB at i * 256 MiB (pages i * 0x10000 to
// i * 0x10000 + 0xFFFF) to the SI at router 8 + i; regions 8..15 are disabled and zero, so the
// upper half of the 32-bit space misses.
std::array<Region, kNumRegions> edge_map() {
  std::array<Region, kNumRegions> map{};
  for (int i = 0; i < 8; ++i) {
    map[i].base = static_cast<uint64_t>(i) << 16;
    map[i].limit = (static_cast<uint64_t>(i) << 16) | 0xFFFFull;
    map[i].dest = 8 + i;
    map[i].enable = true;
  }
  return map;
}

// Sensor hub: regions 0..2 map 256 MiB each (pages 0x00000 - 0x0FFFF, 0x10000 - 0x1FFFF,
// 0x20000 - 0x2FFFF) to the SIs at routers 6, 7 and 3.
std::array<Region, kNumRegions> hub_map() {
  std::array<Region, kNumRegions> map{};
  const int dest[3] = {6, 7, 3};
  for (int i = 0; i < 3; ++i) {
    map[i].base = static_cast<uint64_t>(i) << 16;
    map[i].limit = (static_cast<uint64_t>(i) << 16) | 0xFFFFull;
    map[i].dest = dest[i];
    map[i].enable = true;
  }
  return map;
}

const std::vector<AxiConfig>& axi_configs() {
  static const std::vector<AxiConfig> list = {
      {0, 32, 64, 64, 1, edge_map()},
      {1, 32, 64, 64, 1, edge_map()},
      {2, 32, 32, 32, 1, hub_map()},
  };
  return list;
}

int log2_exact(int value) {
  int n = 0;
  while ((1 << n) < value) ++n;
  return n;
}

int ceil_div(int a, int b) { return (a + b - 1) / b; }

}  // namespace

const AxiConfig* axi_config(int index) {
  if (index < 0 || index >= static_cast<int>(axi_configs().size())) return nullptr;
  return &axi_configs()[index];
}

int AddrMap::match(uint64_t addr) const {
  const uint64_t page = addr >> kPageShift;
  for (int i = 0; i < kNumRegions; ++i) {
    const Region& r = region[i];
    if (r.enable && r.base <= page && page <= r.limit) return i;
  }
  return -1;
}

bool burst_legal(const AxiConfig& cfg, uint64_t addr, int len, int size, int burst, bool lite) {
  if (lite) return true;
  const int strb_w = cfg.data_w / 8;
  if (len < 0 || len > 15) return false;
  if (size < 0 || size > log2_exact(strb_w)) return false;
  if (burst < kBurstFixed || burst > kBurstWrap) return false;
  const uint64_t bytes = 1ull << size;
  if (burst == kBurstWrap) {
    if (len != 1 && len != 3 && len != 7 && len != 15) return false;
    if ((addr & (bytes - 1)) != 0) return false;
  }
  if (burst == kBurstIncr) {
    const uint64_t last = (addr & ~(bytes - 1)) + bytes * static_cast<uint64_t>(len + 1) - 1;
    if ((addr >> 12) != (last >> 12)) return false;
  }
  return true;
}

int expect(const AxiConfig& cfg, const AddrMap& map, uint64_t addr, int len, int size, int burst,
           bool lite) {
  if (!burst_legal(cfg, addr, len, size, burst, lite)) return kExpectSlverr;
  const int r = map.match(addr);
  if (r < 0) return kExpectDecerr;
  return map.region[r].dest;
}

// Request: type 1, tag, slot, epoch, len 8, size 3, burst 2, lock 1, cache 4, prot 3, qos 4,
// user, addr; AW and AR alike.
int req_bits(const AxiConfig& cfg) {
  return 1 + kTagW + kSlotW + kEpochW + 8 + 3 + 2 + 1 + 4 + 3 + 4 + cfg.user_w + cfg.addr_w;
}

int req_flits(const AxiConfig& cfg, bool /*is_aw*/) { return ceil_div(req_bits(cfg), cfg.flit_w); }

int strb_flits(const AxiConfig& cfg, int beats) {
  return ceil_div(beats * (cfg.data_w / 8), cfg.flit_w);
}

int w_flits(const AxiConfig& cfg, int beats, bool partial) {
  const int per_beat = cfg.data_w / cfg.flit_w;
  return 1 + (partial ? strb_flits(cfg, beats) : 0) + beats * per_beat;
}

int b_flits(const AxiConfig& /*cfg*/) { return 1; }

int r_flits(const AxiConfig& cfg, int beats) { return 1 + beats * (cfg.data_w / cfg.flit_w); }

void MiTracker::reset() {
  slot_ = {};
  for (auto& q : order_) q.clear();
  lost_.clear();
}

int MiTracker::expected_epoch(int s) const {
  const Slot& x = slot_[s];
  if (!x.epoch_known) return -1;
  if (x.outcome == kLost || x.outcome == kTimedOut) return (x.epoch + 1) & ((1 << kEpochW) - 1);
  return x.epoch;
}

int MiTracker::issue(bool is_read, int tag, int slot, int epoch, int beats) {
  Slot& x = slot_[slot];
  int code = 0;
  if (x.busy) {
    code = kBadSlot;
  } else if (expected_epoch(slot) >= 0 && expected_epoch(slot) != epoch) {
    code = kBadEpoch;
  }
  if (x.busy) {
    auto& q = order_[x.tag];
    for (std::size_t i = 0; i < q.size(); ++i) {
      if (q[i] == slot) {
        q.erase(q.begin() + static_cast<long>(i));
        break;
      }
    }
  }
  x = Slot{};
  x.busy = true;
  x.is_read = is_read;
  x.tag = tag;
  x.beats = is_read ? beats : 1;
  x.epoch = epoch;
  x.epoch_known = true;
  order_[tag].push_back(slot);
  return code;
}

void MiTracker::finish(int s, int outcome) {
  Slot& x = slot_[s];
  x.outcome = outcome;
  x.fill = x.is_read ? x.beats - x.delivered : 0;
  x.busy = false;
  auto& q = order_[x.tag];
  for (std::size_t i = 0; i < q.size(); ++i) {
    if (q[i] == s) {
      q.erase(q.begin() + static_cast<long>(i));
      break;
    }
  }
}

int MiTracker::response(bool is_read, int tag, int slot, int epoch, int beats, bool last,
                        int first) {
  lost_.clear();
  if (slot < 0 || slot >= kNumSlots || tag < 0 || tag >= 16) return kDrop;
  Slot& x = slot_[slot];
  if (!x.busy || x.tag != tag || x.is_read != is_read || x.epoch != epoch) return kDrop;
  // Older slots of the tag: their responses can no longer come (one path, in order per VC).
  std::vector<int> older;
  for (int s : order_[tag]) {
    if (s == slot) break;
    older.push_back(s);
  }
  for (int s : older) {
    finish(s, kLost);
    lost_.push_back(s);
  }
  if (!is_read) {
    x.delivered = 0;
    finish(slot, kDone);
    return static_cast<int>(lost_.size());
  }
  // Placed by first: SLVERR beats up to first; first below pos or past len drains the packet.
  x.pad = 0;
  x.drained = first < x.delivered || first >= x.beats;
  if (x.drained) return static_cast<int>(lost_.size());
  x.pad = first - x.delivered;
  x.delivered += x.pad + beats;
  if (x.delivered > x.beats) x.delivered = x.beats;  // beats past len + 1 are dropped
  // A packet with last ends the burst: the beats still missing are the fill of finish().
  if (last || x.delivered >= x.beats) finish(slot, kDone);
  return static_cast<int>(lost_.size());
}

int MiTracker::timeout(int slot, int epoch) {
  if (slot < 0 || slot >= kNumSlots) return kDrop;
  Slot& x = slot_[slot];
  if (!x.epoch_known || x.epoch != epoch) return kDrop;
  if (x.busy) {
    finish(slot, kTimedOut);
  } else {
    x.outcome = kTimedOut;
    x.fill = x.is_read ? x.beats - x.delivered : 0;
  }
  return 0;
}

AddrMap& dpi_map(int index) {
  static std::vector<AddrMap> maps;
  static std::vector<bool> init;
  if (maps.empty()) {
    maps.resize(axi_configs().size());
    init.assign(axi_configs().size(), false);
  }
  if (!init[index]) {
    maps[index].reset(axi_configs()[index]);
    init[index] = true;
  }
  return maps[index];
}

}  // namespace axi
}  // namespace ori
