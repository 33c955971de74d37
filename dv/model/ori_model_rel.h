// ori_model_rel.h: reference model of the counter values and of the error-log captures
// (C++ reference model document, "Counters" and "Error capture").
//
// Written from the specifications (register specification, counter node; reliability
// specification; flit and link specification, "Header" and "SECDED code"; router
// specification, "Errors"), never from the RTL. Uses the routing model of ori_model.h.
#ifndef ORI_MODEL_REL_H
#define ORI_MODEL_REL_H

#include <array>
#include <cstdint>
#include <vector>

#include "ori_model.h"

namespace ori {

constexpr int kNumClasses = 3;  // 0 responses (VC0), 1 write data (VC1), 2 requests (VC2)
constexpr int kLogPortNi = 5;

// ---------------------------------------------------------------------------------------------
// Expected flit counts (a) and busy and stall bounds (b)
// ---------------------------------------------------------------------------------------------
struct Packet {
  int src;  // source router (its NI injects)
  int dst;  // destination router (its NI ejects)
  int cls;  // message class = VC
  int flits;
};

struct PortCounts {
  long long flits = 0;    // flits that leave on the port
  long long packets = 0;  // packets that leave on the port
};

struct CountModel {
  int cfg = -1;
  int n = 0;
  std::vector<std::array<PortCounts, kNumPorts>> port;  // [router][output port]
  std::vector<std::array<long long, kNumClasses>> inj;  // [router][class] NI_INJ_FLITS
  std::vector<std::array<long long, kNumClasses>> ej;   // [router][class] NI_EJ_FLITS
  long long route_errors = 0;                           // packets that met a route error
};

// Empty counts for a configuration; false for an index out of range.
bool count_reset(CountModel& m, int cfg);
// Add one packet: the source NI injects every flit; every router on its path sends every flit
// on its output port (the destination router on Local); the destination NI ejects them. A
// packet that meets a route error is injected, then discarded at the router where the error
// is: it leaves on no port from there and is not ejected. Returns the routers on the path,
// -1 for a route error, -2 for bad arguments (nothing added).
int count_add(CountModel& m, const Packet& p);

// Bounds of a port's busy and credit-stall counters over a window of `window` counted cycles
// in which the packets added were sent. lone: the packets went one at a time through an idle
// fabric (each after the previous one left every port), so none waits for another.
struct Bounds {
  long long busy_min;
  long long busy_max;
  long long stall_min;
  long long stall_max;
};
Bounds count_bounds(const CountModel& m, int router, int port, long long window, bool lone);
// 0 when measured (busy, flits, stall) meet the flit count and the bounds; else the first
// failed rule: 1 flits differ, 2 busy below flits, 3 busy above its maximum, 4 stall above
// busy, 5 stall above its maximum, -1 bad arguments.
int count_check(const CountModel& m, int router, int port, long long window, bool lone,
                long long busy, long long flits, long long stall);

// ---------------------------------------------------------------------------------------------
// Error-log counters (reliability specification, "Error log node")
// ---------------------------------------------------------------------------------------------
// Every error and NI event counter of an error-log node is 16 bits and saturates at 0xFFFF.
// The node's counter-overflow flag (ERR_STATUS bit 2, write-1-to-clear) is set by the event
// that brings a counter from below 0xFFFF to 0xFFFF; later events of a saturated counter are
// not counted and do not set it again. ERR_CLEAR bit 1 zeroes the counters and keeps the
// flag; the events of the cycle of a counter clear count from zero. A write-1-to-clear of the
// flag in the cycle of an event that sets it loses (the event comes after the clear).
constexpr uint32_t kErrCntMax = 0xFFFF;
struct ErrCounter {
  uint32_t value = 0;
  bool overflow = false;  // the node's flag, as this counter alone sets it
};
// One cycle of a counter: inc events (0, 1 or 2: the header and payload side of a port),
// clear_cnt (ERR_CLEAR bit 1 in this cycle), clear_flag (a write of 1 to ERR_STATUS bit 2 in
// this cycle). Returns true when the events of this cycle set the overflow flag.
bool err_cnt_step(ErrCounter& c, int inc, bool clear_cnt, bool clear_flag);

// ---------------------------------------------------------------------------------------------
// SECDED code (flit and link specification, "SECDED code") and error capture (c)
// ---------------------------------------------------------------------------------------------
int secded_chk_w(int k);
// Column of codeword bit i (0 <= i < k + r) of the parity-check matrix, as an r-bit value.
uint32_t secded_column(int k, int i);
// Codeword mask: bit i of the codeword is bit i % 32 of word i / 32.
using Mask = std::array<uint32_t, 4>;
// Syndrome of a codeword that differs from a valid one in the mask bits: XOR of their columns.
uint32_t secded_syndrome(int k, const Mask& mask);
enum class Decode { kNone, kCorrected, kUncorrectable };
// Decoder outcome for a syndrome; *bit gets the corrected bit for kCorrected (may be null).
Decode secded_decode(int k, uint32_t syndrome, int* bit);
int mask_weight(const Mask& m);

// Header data bits of a configuration, LSB first: src, dst (clog2(routers) bits each), vc (2),
// poison, tail, head.
struct Header {
  int head;
  int tail;
  int poison;
  int vc;
  int dst;
  int src;
};
int id_w(int cfg);           // clog2(routers); -1 for a bad index
int hdr_data_w(int cfg);     // header data bits
int flit_data_w(int cfg);    // payload data bits (64 edge, 32 hub and test ring)
uint32_t hdr_pack(int cfg, const Header& h);
Header hdr_unpack(int cfg, uint32_t bits);

// Log events at the port that checks a flit hit by an injection (router specification,
// "Errors"): a header-side and a payload-side event.
struct ErrEvent {
  int kind = 0;  // err_type_e: 0 none, 1 hdr corrected, 2 hdr uncorrectable, 3 pl corrected,
                 // 4 pl uncorrectable
  uint32_t syndrome = 0;
  int vc = 0;
  int src = 0;
  int dst = 0;
};
struct ErrExpect {
  ErrEvent hdr;
  ErrEvent pl;
  bool discarded = false;  // the flit is discarded at that input (uncorrectable header while
                           // the VC expects a head)
  bool rebuilt = false;    // accepted as a rebuilt poisoned tail (uncorrectable header inside
                           // a packet)
  bool poisoned = false;   // leaves the port with poison set
  bool exact = true;       // false when a mask has three or more bits: a SECDED code may
                           // miscorrect them, and the rows below assume it does as the
                           // decoder's columns say, without the VC-mismatch case
};
// Expected events of a flit with header h (as sent, a valid codeword) of VC link_vc, hit by
// hdr_mask and pl_mask. in_packet: the flit is not the first of its packet at that input (the
// VC is in a packet); pkt_src and pkt_dst are the packet's head fields (the arrival registers).
ErrExpect err_expect(int cfg, const Header& h, int link_vc, const Mask& hdr_mask,
                     const Mask& pl_mask, bool in_packet);
// True for an event kind that captures (every kind except none and the corrected ones).
bool kind_captures(int kind);
// The port that checks a flit injected at (router, port): port 0..4 an output port, to the
// neighbour's facing input (or, for Local, the NI ejection port, log port 5, of the same
// router); port 5 the NI injection port, to the same router's Local input (log port 0).
// false when the port is absent.
bool err_site(int cfg, int router, int port, int* rx_router, int* rx_log_port);

}  // namespace ori

#endif  // ORI_MODEL_REL_H
