// ori_model_axi.h: reference model of the AXI network interfaces (doc/model.rst, "AXI
// network interfaces"): the MI address decode (16 regions, lowest index wins, reset map of the
// configuration), the burst legality rules, the expected outcome of a request (destination,
// SLVERR for an illegal burst, DECERR for a miss) and the packet sizes of the layouts.
//
// Written from the AXI network interface specification and the architecture, never from the
// RTL. Configuration indices as in ori_model.h; index 3 (test ring) has no AXI interfaces.
#ifndef ORI_MODEL_AXI_H
#define ORI_MODEL_AXI_H

#include <array>
#include <cstdint>

namespace ori {
namespace axi {

constexpr int kNumRegions = 16;
constexpr int kTagW = 4;
constexpr int kRespW = 2;
constexpr int kWseqW = 4;  // write sequence number in the AW request and the W head

enum Resp : int { kRespOkay = 0, kRespExokay = 1, kRespSlverr = 2, kRespDecerr = 3 };
enum Burst : int { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };

// Outcome of a request at the MI: a destination node, or a local response.
constexpr int kExpectSlverr = -2;  // illegal burst, answered SLVERR locally
constexpr int kExpectDecerr = -3;  // address decode miss, answered DECERR locally

struct Region {
  uint64_t base = 0;
  uint64_t limit = 0;  // inclusive
  int dest = 0;
  bool enable = false;
};

struct AxiConfig {
  int index;
  int addr_w;
  int data_w;
  int flit_w;
  int user_w;
  std::array<Region, kNumRegions> reset_map;
};

// nullptr for an index without AXI interfaces or out of range.
const AxiConfig* axi_config(int index);

// Address map as programmed at one MI.
struct AddrMap {
  std::array<Region, kNumRegions> region;
  void reset(const AxiConfig& cfg) { region = cfg.reset_map; }
  // Index of the lowest enabled region with base <= addr <= limit, -1 on a miss.
  int match(uint64_t addr) const;
};

// Burst legality of the specification; AXI4-Lite requests are single full-width beats and
// always legal.
bool burst_legal(const AxiConfig& cfg, uint64_t addr, int len, int size, int burst, bool lite);

// Destination node (>= 0), kExpectSlverr or kExpectDecerr. An illegal burst is SLVERR
// whatever its address (legality is checked before the decode).
int expect(const AxiConfig& cfg, const AddrMap& map, uint64_t addr, int len, int size, int burst,
           bool lite);

// Packet sizes in flits (specification, "Packet layouts").
int req_flits(const AxiConfig& cfg, bool is_aw);  // AW with its write sequence number
int strb_flits(const AxiConfig& cfg, int beats);  // strobe flits of a partial W packet
int w_flits(const AxiConfig& cfg, int beats, bool partial);
int b_flits(const AxiConfig& cfg);
int r_flits(const AxiConfig& cfg, int beats);

// Mutable per-configuration map used by the DPI functions (reset values at first use).
AddrMap& dpi_map(int index);

}  // namespace axi
}  // namespace ori

#endif  // ORI_MODEL_AXI_H
