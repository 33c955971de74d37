// ori_model_axi.h: reference model of the AXI network interfaces (doc/model.rst, "AXI
// network interfaces"): the MI address decode (16 regions, lowest index wins, reset map of the
// configuration), the burst legality rules, the expected outcome of a request (destination,
// SLVERR for an illegal burst, DECERR for a miss), the packet sizes of the layouts, and the
// MI's response matching by slot and epoch (MiTracker): which transaction a response
// completes, which older ones it proves lost, which responses are late and dropped, the
// SLVERR fill of a read whose R packets were lost, and the epoch a reused slot must carry.
//
// Written from the AXI network interface specification and the architecture, never from the
// RTL. Configuration indices as in ori_model.h; index 3 (test ring) has no AXI interfaces.
// Regions are at 4 KiB granularity: base and limit are page numbers (address bits 12 and up),
// and only the start address of a burst is decoded.
#ifndef ORI_MODEL_AXI_H
#define ORI_MODEL_AXI_H

#include <array>
#include <cstdint>
#include <vector>

namespace ori {
namespace axi {

constexpr int kNumRegions = 16;
constexpr int kPageShift = 12;  // 4 KiB pages
constexpr int kTagW = 4;
constexpr int kRespW = 2;
constexpr int kSlotW = 4;   // MI outstanding-table index in every packet
constexpr int kEpochW = 4;  // epoch of the slot in every packet
constexpr int kNumSlots = 1 << kSlotW;

enum Resp : int { kRespOkay = 0, kRespExokay = 1, kRespSlverr = 2, kRespDecerr = 3 };
enum Burst : int { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };

// Outcome of a request at the MI: a destination node, or a local response.
constexpr int kExpectSlverr = -2;  // illegal burst, answered SLVERR locally
constexpr int kExpectDecerr = -3;  // address decode miss, answered DECERR locally

struct Region {
  uint64_t base = 0;   // first page
  uint64_t limit = 0;  // last page, inclusive; base > limit matches nothing
  int dest = 0;
  bool enable = false;
};

struct AxiConfig {
  int index;
  int addr_w;  // page numbers have addr_w - 12 bits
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
  // Index of the lowest enabled region with base <= addr >> 12 <= limit, -1 on a miss.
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
int req_bits(const AxiConfig& cfg);               // AW and AR alike, with slot and epoch
int req_flits(const AxiConfig& cfg, bool is_aw);  // the same for AW and AR
int strb_flits(const AxiConfig& cfg, int beats);  // strobe flits of a partial W packet
int w_flits(const AxiConfig& cfg, int beats, bool partial);
int b_flits(const AxiConfig& cfg);
int r_flits(const AxiConfig& cfg, int beats);

// MI response matching (AXI network interface specification, "Outstanding table and tags",
// "Read path", "Timeout"), as a manager would see it: a response names {tag, slot, epoch};
// per tag responses return in order, so a response of a younger slot of the tag proves every
// older slot of the tag lost, and those are answered SLVERR at once, in AXI order (a read with
// the beats still missing as SLVERR, RLAST on beat len + 1). A response whose slot is free,
// of another tag or direction, or of another epoch is late and dropped. A read completes at
// its beat count (RLAST from the count, never from another read's beats). Every R packet is
// placed by its first field (the burst beat index of its first beat) against the beats
// delivered for the slot (pos): first above pos is preceded by first - pos SLVERR beats (the
// packets in between were lost), so each beat keeps its own position; first below pos or above
// len is drained (discard) and delivers nothing; a packet with last whose beats end before the
// count completes the read with SLVERR beats after its own (the fill); beats past len + 1 are
// dropped. A drained packet is still a live response of its slot: it proves older slots of the
// tag lost, but it completes nothing, even with last (the specification does not say that it
// does; the read is then resolved by loss detection or the timeout). A slot whose transaction
// timed out or was declared lost advances its epoch (mod 16) for its next transaction.
class MiTracker {
 public:
  enum Code : int {
    kDrop = -4,      // late or stale response, dropped
    kBadSlot = -5,   // issue on a busy slot
    kBadEpoch = -6,  // issue with an epoch other than the slot's
  };
  enum Outcome : int { kOpen = 0, kDone = 1, kLost = 2, kTimedOut = 3 };
  struct Slot {
    bool busy = false;
    bool is_read = false;
    int tag = 0;
    int beats = 0;      // len + 1 (1 for a write)
    int delivered = 0;  // R beats delivered from the network
    int epoch = 0;
    bool epoch_known = false;  // false until the slot's first request after reset
    int outcome = kOpen;
    int fill = 0;  // SLVERR fill beats of the last completion
    int pad = 0;   // SLVERR beats placed before the last R packet taken
    bool drained = false;  // the last R packet taken was drained (first below pos or past len)
  };
  void reset();
  // A network request left the MI on slot with epoch; 0, kBadSlot or kBadEpoch (registered
  // in any case, its epoch taken as the slot's from then on).
  int issue(bool is_read, int tag, int slot, int epoch, int beats);
  // A response packet reached the MI: B (beats 0, first 0) or R packet of beats with last and
  // first. Returns kDrop, or the number of older slots of the tag that it proves lost (listed
  // by lost()); slot().pad and slot().drained say where the R packet's beats went.
  int response(bool is_read, int tag, int slot, int epoch, int beats, bool last, int first);
  // The MI's timeout answered the transaction {slot, epoch}: a busy slot is completed; a slot
  // whose last transaction (of that epoch) the model had completed by a response is marked
  // timed out instead (that response came in the cycle of the timeout and was dropped). 0, or
  // kDrop when the slot holds another epoch.
  int timeout(int slot, int epoch);
  // Slots declared lost by the last response(), oldest first.
  const std::vector<int>& lost() const { return lost_; }
  const Slot& slot(int s) const { return slot_[s]; }
  // Epoch the next request on slot must carry, -1 while unknown.
  int expected_epoch(int s) const;

 private:
  void finish(int s, int outcome);
  std::array<Slot, kNumSlots> slot_{};
  std::array<std::vector<int>, 16> order_{};  // per tag, busy slots in issue order
  std::vector<int> lost_;
};

// Mutable per-configuration map used by the DPI functions (reset values at first use).
AddrMap& dpi_map(int index);

}  // namespace axi
}  // namespace ori

#endif  // ORI_MODEL_AXI_H
