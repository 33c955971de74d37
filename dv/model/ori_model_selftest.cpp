// ori_model_selftest.cpp: checks the reference model against facts worked out by hand from the
// specification (topology of the network document, dimension order and up-down rules of the
// router and model documents, latency budget of the requirements), through the C++ API and
// the DPI-C functions. Prints "N passed, N failed" and exits non-zero on any failure.
#include <cstdio>
#include <string>
#include <vector>

#include "ori_model.h"
#include "ori_model_axi.h"

extern "C" {
int ori_model_num_routers(int cfg);
int ori_model_neighbor(int cfg, int router, int port);
int ori_model_route(int cfg, int router, int in_port, int dst);
int ori_model_path_len(int cfg, int src, int dst);
int ori_model_table_entry(int cfg, int router, int dst, int phase);
int ori_model_in_phase(int cfg, int router, int port);
int ori_model_check_tables(int cfg);
int ori_model_latency_budget(int cfg, int src, int dst);
int ori_model_out_subvc(int cfg, int router, int in_port, int s_in, int dst);
int ori_model_eject_subvc(int cfg, int src, int dst);
int ori_model_dateline_dims(int cfg, int src, int dst);
int ori_model_subvcs(int cfg);
int ori_model_axi_reset_map(int cfg);
int ori_model_axi_set_region(int cfg, int idx, int64_t base, int64_t limit, int dest,
                             int enable);
int64_t ori_model_axi_region(int cfg, int idx, int field);
int ori_model_axi_match(int cfg, int64_t addr);
int ori_model_axi_expect(int cfg, int64_t addr, int len, int size, int burst, int lite);
}

namespace {

int g_passed = 0;
int g_failed = 0;

void expect_eq(const std::string& what, long got, long want) {
  if (got == want) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL %s: got %ld, expected %ld\n", what.c_str(), got, want);
  }
}

void expect_true(const std::string& what, bool cond) { expect_eq(what, cond ? 1 : 0, 1); }

bool has_error(const ori::CheckResult& res, const std::string& text) {
  for (const std::string& e : res.errors) {
    if (e.find(text) != std::string::npos) return true;
  }
  return false;
}

constexpr int kEdgeXy = 0;
constexpr int kEdgeYx = 1;
constexpr int kHub = 2;
constexpr int kRing6 = 3;
constexpr int kTorusXy = ori::kCfgTorusXy;
constexpr int kTorusYx = ori::kCfgTorusYx;

using ori::kPortEast;
using ori::kPortLocal;
using ori::kPortNorth;
using ori::kPortSouth;
using ori::kPortWest;

void test_sizes() {
  expect_eq("routers edge XY", ori_model_num_routers(kEdgeXy), 16);
  expect_eq("routers edge YX", ori_model_num_routers(kEdgeYx), 16);
  expect_eq("routers hub", ori_model_num_routers(kHub), 8);
  expect_eq("routers ring6", ori_model_num_routers(kRing6), 6);
  expect_eq("routers cfg 6 out of range", ori_model_num_routers(6), -1);
  expect_eq("routers cfg -1 out of range", ori_model_num_routers(-1), -1);
}

void test_topology() {
  // 4x4 mesh, id = y * 4 + x: router 5 is (1, 1).
  expect_eq("mesh 5 North", ori_model_neighbor(kEdgeXy, 5, kPortNorth), 9);
  expect_eq("mesh 5 East", ori_model_neighbor(kEdgeXy, 5, kPortEast), 6);
  expect_eq("mesh 5 South", ori_model_neighbor(kEdgeXy, 5, kPortSouth), 1);
  expect_eq("mesh 5 West", ori_model_neighbor(kEdgeXy, 5, kPortWest), 4);
  expect_eq("mesh 5 Local", ori_model_neighbor(kEdgeXy, 5, kPortLocal), -1);
  expect_eq("mesh 0 West edge", ori_model_neighbor(kEdgeXy, 0, kPortWest), -1);
  expect_eq("mesh 0 South edge", ori_model_neighbor(kEdgeXy, 0, kPortSouth), -1);
  expect_eq("mesh 15 North edge", ori_model_neighbor(kEdgeXy, 15, kPortNorth), -1);
  expect_eq("mesh 15 East edge", ori_model_neighbor(kEdgeXy, 15, kPortEast), -1);
  expect_eq("mesh 3 North", ori_model_neighbor(kEdgeXy, 3, kPortNorth), 7);
  // Hybrid: ring 0-1-2-3, bridge 0.South <-> 4.West, mesh 4 (0,0) 5 (1,0) 6 (0,1) 7 (1,1).
  expect_eq("hub 0 East", ori_model_neighbor(kHub, 0, kPortEast), 1);
  expect_eq("hub 0 West", ori_model_neighbor(kHub, 0, kPortWest), 3);
  expect_eq("hub 3 East wraps", ori_model_neighbor(kHub, 3, kPortEast), 0);
  expect_eq("hub 0 South bridge", ori_model_neighbor(kHub, 0, kPortSouth), 4);
  expect_eq("hub 4 West bridge", ori_model_neighbor(kHub, 4, kPortWest), 0);
  expect_eq("hub 1 South", ori_model_neighbor(kHub, 1, kPortSouth), -1);
  expect_eq("hub 1 North", ori_model_neighbor(kHub, 1, kPortNorth), -1);
  expect_eq("hub 4 North", ori_model_neighbor(kHub, 4, kPortNorth), 6);
  expect_eq("hub 4 East", ori_model_neighbor(kHub, 4, kPortEast), 5);
  expect_eq("hub 4 South", ori_model_neighbor(kHub, 4, kPortSouth), -1);
  expect_eq("hub 7 South", ori_model_neighbor(kHub, 7, kPortSouth), 5);
  expect_eq("hub 7 West", ori_model_neighbor(kHub, 7, kPortWest), 6);
  expect_eq("hub 5 West", ori_model_neighbor(kHub, 5, kPortWest), 4);
  const ori::Config& hub = *ori::config_by_index(kHub);
  expect_eq("hub facing port of 0.South", ori::neighbor_port(hub, 0, kPortSouth), kPortWest);
  expect_eq("hub facing port of 4.West", ori::neighbor_port(hub, 4, kPortWest), kPortSouth);
  expect_eq("hub facing port of 1.East", ori::neighbor_port(hub, 1, kPortEast), kPortWest);
  expect_eq("hub facing port of 6.South", ori::neighbor_port(hub, 6, kPortSouth), kPortNorth);
  expect_true("hub 0 has no Local port", !ori::port_present(hub, 0, kPortLocal));
  expect_true("hub 4 has no Local port", !ori::port_present(hub, 4, kPortLocal));
  expect_true("hub 5 has a Local port", ori::port_present(hub, 5, kPortLocal));
  // Ring of 6.
  expect_eq("ring6 5 East wraps", ori_model_neighbor(kRing6, 5, kPortEast), 0);
  expect_eq("ring6 0 West wraps", ori_model_neighbor(kRing6, 0, kPortWest), 5);
  expect_eq("ring6 2 East", ori_model_neighbor(kRing6, 2, kPortEast), 3);
  expect_eq("ring6 2 North", ori_model_neighbor(kRing6, 2, kPortNorth), -1);
  expect_eq("ring6 0 South", ori_model_neighbor(kRing6, 0, kPortSouth), -1);
  // Every link is symmetric: the facing port of the neighbour leads back.
  int asymmetric = 0;
  for (int c = 0; c < ori::kNumConfigs; ++c) {
    const ori::Config& cfg = *ori::config_by_index(c);
    for (int r = 0; r < ori::num_routers(cfg); ++r) {
      for (int p = 1; p < ori::kNumPorts; ++p) {
        const int m = ori::neighbor(cfg, r, p);
        if (m < 0) continue;
        if (ori::neighbor(cfg, m, ori::neighbor_port(cfg, r, p)) != r) ++asymmetric;
      }
    }
  }
  expect_eq("asymmetric links", asymmetric, 0);
}

void test_dimension_order() {
  // Router 5 (1,1) to 10 (2,2): XY corrects x first, YX y first.
  expect_eq("XY 5->10", ori_model_route(kEdgeXy, 5, kPortLocal, 10), kPortEast);
  expect_eq("YX 5->10", ori_model_route(kEdgeYx, 5, kPortLocal, 10), kPortNorth);
  // Router 12 (0,3) to 3 (3,0).
  expect_eq("XY 12->3", ori_model_route(kEdgeXy, 12, kPortLocal, 3), kPortEast);
  expect_eq("YX 12->3", ori_model_route(kEdgeYx, 12, kPortLocal, 3), kPortSouth);
  // Router 6 (2,1) to 4 (0,1): same row, West in both orders.
  expect_eq("XY 6->4", ori_model_route(kEdgeXy, 6, kPortEast, 4), kPortWest);
  expect_eq("YX 6->4", ori_model_route(kEdgeYx, 6, kPortEast, 4), kPortWest);
  // Router 6 (2,1) to 14 (2,3) arriving from the South: North.
  expect_eq("XY 6->14", ori_model_route(kEdgeXy, 6, kPortSouth, 14), kPortNorth);
  // Arrival at the destination: Local.
  expect_eq("XY 10 from West to 10", ori_model_route(kEdgeXy, 10, kPortWest, 10), kPortLocal);
  // Route errors: destination beyond the router count, output equal to input.
  expect_eq("XY dst 16", ori_model_route(kEdgeXy, 5, kPortLocal, 16), -1);
  expect_eq("XY 5 Local to 5", ori_model_route(kEdgeXy, 5, kPortLocal, 5), -1);
  expect_eq("XY 5 from East to 6", ori_model_route(kEdgeXy, 5, kPortEast, 6), -1);
  expect_eq("XY input port absent", ori_model_route(kEdgeXy, 0, kPortWest, 5), -1);
  // Path lengths and budget: corner to corner 7 routers, 2 * 7 + 4 = 18.
  expect_eq("XY len 0->15", ori_model_path_len(kEdgeXy, 0, 15), 7);
  expect_eq("YX len 15->0", ori_model_path_len(kEdgeYx, 15, 0), 7);
  expect_eq("XY len 3->12", ori_model_path_len(kEdgeXy, 3, 12), 7);
  expect_eq("XY len 5->10", ori_model_path_len(kEdgeXy, 5, 10), 3);
  expect_eq("XY len 0->1", ori_model_path_len(kEdgeXy, 0, 1), 2);
  expect_eq("XY len 4->4", ori_model_path_len(kEdgeXy, 4, 4), 1);
  expect_eq("XY budget 0->15", ori_model_latency_budget(kEdgeXy, 0, 15), 18);
  expect_eq("YX budget 12->3", ori_model_latency_budget(kEdgeYx, 12, 3), 18);
  expect_eq("XY budget 0->1", ori_model_latency_budget(kEdgeXy, 0, 1), 8);
  expect_eq("XY table entry", ori_model_table_entry(kEdgeXy, 0, 1, 0), -1);
  expect_eq("XY in phase", ori_model_in_phase(kEdgeXy, 5, kPortWest), ori::kPhaseUp);
  expect_eq("XY check", ori_model_check_tables(kEdgeXy), 1);
  expect_eq("YX check", ori_model_check_tables(kEdgeYx), 1);
}

void test_hub_tables() {
  const ori::Config& hub = *ori::config_by_index(kHub);
  // Levels from router 0: 1, 3 and 4 are its neighbours; 2, 5, 6 one further; 7 last.
  const std::vector<int> level = ori::bfs_levels(hub);
  const int want_level[8] = {0, 1, 2, 1, 1, 2, 2, 3};
  for (int r = 0; r < 8; ++r) {
    expect_eq("hub level " + std::to_string(r), level[static_cast<std::size_t>(r)],
              want_level[r]);
  }
  // Phase labels: down where the link into the port is travelled away from the root.
  expect_eq("hub label 1.West (from 0)", ori_model_in_phase(kHub, 1, kPortWest), 1);
  expect_eq("hub label 1.East (from 2)", ori_model_in_phase(kHub, 1, kPortEast), 0);
  expect_eq("hub label 4.West (from 0)", ori_model_in_phase(kHub, 4, kPortWest), 1);
  expect_eq("hub label 4.North (from 6)", ori_model_in_phase(kHub, 4, kPortNorth), 0);
  expect_eq("hub label 7.South (from 5)", ori_model_in_phase(kHub, 7, kPortSouth), 1);
  expect_eq("hub label 7.West (from 6)", ori_model_in_phase(kHub, 7, kPortWest), 1);
  expect_eq("hub label 6.East (from 7)", ori_model_in_phase(kHub, 6, kPortEast), 0);
  expect_eq("hub label 0.South (from 4)", ori_model_in_phase(kHub, 0, kPortSouth), 0);
  expect_eq("hub label 5.Local", ori_model_in_phase(kHub, 5, kPortLocal), 0);
  // 1 -> 3: via 0 (up, then down); via 2 would turn down to up.
  expect_eq("hub 1->3", ori_model_route(kHub, 1, kPortLocal, 3), kPortWest);
  // 2 -> 5: via 3 or 1, both four hops; East (2) is the lower port.
  expect_eq("hub 2->5", ori_model_route(kHub, 2, kPortLocal, 5), kPortEast);
  // 5 -> 6: via 4 (up, down); via 7 would turn down to up.
  expect_eq("hub 5->6", ori_model_route(kHub, 5, kPortLocal, 6), kPortWest);
  // 4 -> 7 arriving from the bridge (down): via 6 or 5, North is the lower port.
  expect_eq("hub 4 from West ->7", ori_model_route(kHub, 4, kPortWest, 7), kPortNorth);
  // 7 -> 6 arriving from 5 (down): 7 -> 6 is up, no legal hop.
  expect_eq("hub 7 from South ->6", ori_model_route(kHub, 7, kPortSouth, 6), -1);
  // 3 -> 2 is one down hop.
  expect_eq("hub 3->2", ori_model_route(kHub, 3, kPortLocal, 2), kPortWest);
  // Routers 0 and 4 have no endpoint: no route to them.
  expect_eq("hub 1->0", ori_model_route(kHub, 1, kPortLocal, 0), -1);
  expect_eq("hub 5->4", ori_model_route(kHub, 5, kPortLocal, 4), -1);
  expect_eq("hub 1 Local to 1", ori_model_route(kHub, 1, kPortLocal, 1), -1);
  expect_eq("hub 0 from East ->6", ori_model_route(kHub, 0, kPortEast, 6), kPortSouth);
  // Table entries {valid, port}.
  expect_eq("hub entry 1,5,up", ori_model_table_entry(kHub, 1, 5, 0), 8 + kPortWest);
  expect_eq("hub entry 1,5,down", ori_model_table_entry(kHub, 1, 5, 1), 0);
  expect_eq("hub entry 6,6,down", ori_model_table_entry(kHub, 6, 6, 1), 8 + kPortLocal);
  expect_eq("hub entry 0,7,down", ori_model_table_entry(kHub, 0, 7, 1), 8 + kPortSouth);
  expect_eq("hub entry 3,0,up", ori_model_table_entry(kHub, 3, 0, 0), 0);
  expect_eq("hub entry dst 8", ori_model_table_entry(kHub, 3, 8, 0), -1);
  expect_eq("hub entry phase 2", ori_model_table_entry(kHub, 3, 1, 2), -1);
  // Path lengths: 1 -> 0 -> 4 -> 5/6 -> 7; 7 -> 5 -> 4 -> 0 -> 1; 6 -> 4 -> 5.
  expect_eq("hub len 1->7", ori_model_path_len(kHub, 1, 7), 5);
  expect_eq("hub len 7->1", ori_model_path_len(kHub, 7, 1), 5);
  expect_eq("hub len 6->5", ori_model_path_len(kHub, 6, 5), 3);
  expect_eq("hub len 3->2", ori_model_path_len(kHub, 3, 2), 2);
  expect_eq("hub len 1->3", ori_model_path_len(kHub, 1, 3), 3);
  expect_eq("hub len 2->0 (no endpoint)", ori_model_path_len(kHub, 2, 0), -1);
  expect_eq("hub budget 1->7", ori_model_latency_budget(kHub, 1, 7), 14);
  expect_eq("hub check", ori_model_check_tables(kHub), 1);
}

void test_ring6_tables() {
  const ori::Config& ring = *ori::config_by_index(kRing6);
  const std::vector<int> level = ori::bfs_levels(ring);
  const int want_level[6] = {0, 1, 2, 3, 2, 1};
  for (int r = 0; r < 6; ++r) {
    expect_eq("ring6 level " + std::to_string(r), level[static_cast<std::size_t>(r)],
              want_level[r]);
  }
  // 0 -> 3: three down hops either way; East is the lower port.
  expect_eq("ring6 0->3", ori_model_route(kRing6, 0, kPortLocal, 3), kPortEast);
  // 3 -> 0: three up hops either way; East (toward 4) is the lower port.
  expect_eq("ring6 3->0", ori_model_route(kRing6, 3, kPortLocal, 0), kPortEast);
  // 1 -> 5: up to 0, down to 5.
  expect_eq("ring6 1->5", ori_model_route(kRing6, 1, kPortLocal, 5), kPortWest);
  // 2 arriving from 1 (down) toward 0 needs an up hop: route error.
  expect_eq("ring6 2 from West ->0", ori_model_route(kRing6, 2, kPortWest, 0), -1);
  expect_eq("ring6 label 2.West", ori_model_in_phase(kRing6, 2, kPortWest), 1);
  expect_eq("ring6 label 3.East", ori_model_in_phase(kRing6, 3, kPortEast), 1);
  expect_eq("ring6 label 4.East (from 5)", ori_model_in_phase(kRing6, 4, kPortEast), 1);
  expect_eq("ring6 label 4.West (from 3)", ori_model_in_phase(kRing6, 4, kPortWest), 0);
  expect_eq("ring6 len 0->3", ori_model_path_len(kRing6, 0, 3), 4);
  expect_eq("ring6 len 1->5", ori_model_path_len(kRing6, 1, 5), 3);
  expect_eq("ring6 len 2->4", ori_model_path_len(kRing6, 2, 4), 5);
  expect_eq("ring6 budget 0->3", ori_model_latency_budget(kRing6, 0, 3), 12);
  expect_eq("ring6 check", ori_model_check_tables(kRing6), 1);
}

void test_illegal_tables() {
  const ori::Config& hub = *ori::config_by_index(kHub);
  const ori::Config& ring = *ori::config_by_index(kRing6);
  const ori::Tables good_hub = ori::build_updown_tables(hub);
  const ori::Tables good_ring = ori::build_updown_tables(ring);
  expect_true("hub default tables pass", ori::check_tables(hub, &good_hub).ok);

  // Down-to-up turn: at 7, packets from 5 (down) to 6 sent West (7 -> 6 is up).
  ori::Tables turn = good_hub;
  turn.at(7, 6, ori::kPhaseDown) = ori::Entry{true, kPortWest};
  const ori::CheckResult turn_res = ori::check_tables(hub, &turn);
  expect_true("down-to-up turn rejected", !turn_res.ok);
  expect_true("down-to-up turn reported", has_error(turn_res, "down-to-up turn"));

  // Invalid entry on a used path: 1 -> 5 not reached.
  ori::Tables hole = good_hub;
  hole.at(1, 5, ori::kPhaseUp) = ori::Entry{false, kPortLocal};
  const ori::CheckResult hole_res = ori::check_tables(hub, &hole);
  expect_true("invalid entry rejected", !hole_res.ok);
  expect_true("invalid entry reported", has_error(hole_res, "1 -> 5 not reached"));

  // Loop: router 0 sends packets for 3 West to 5, which sends them back East to 0.
  ori::Tables loop = good_ring;
  loop.at(5, 3, ori::kPhaseDown) = ori::Entry{true, kPortEast};
  loop.at(0, 3, ori::kPhaseUp) = ori::Entry{true, kPortWest};
  const ori::CheckResult loop_res = ori::check_tables(ring, &loop);
  expect_true("loop rejected", !loop_res.ok);
  expect_true("loop reported unreached", has_error(loop_res, "0 -> 3 not reached"));

  // Wrong phase label: 7.South marked up.
  ori::Tables label = good_hub;
  label.label(7, kPortSouth) = ori::kPhaseUp;
  const ori::CheckResult label_res = ori::check_tables(hub, &label);
  expect_true("wrong label rejected", !label_res.ok);
  expect_true("wrong label reported", has_error(label_res, "phase label"));

  // Every ring router sends everything East: the ring's channels form a dependency cycle.
  ori::Tables east = good_ring;
  for (int r = 0; r < 6; ++r) {
    for (int d = 0; d < 6; ++d) {
      for (int ph = 0; ph < 2; ++ph) {
        east.at(r, d, ph) = ori::Entry{true, r == d ? kPortLocal : kPortEast};
      }
    }
  }
  const ori::CheckResult east_res = ori::check_tables(ring, &east);
  expect_true("clockwise ring rejected", !east_res.ok);
  expect_true("clockwise ring cycle reported",
              has_error(east_res, "dependency graph has a cycle"));

  // Tables of the wrong size.
  const ori::CheckResult size_res = ori::check_tables(hub, &good_ring);
  expect_true("wrong-size tables rejected", !size_res.ok);
  expect_true("missing tables rejected", !ori::check_tables(hub, nullptr).ok);
}

void test_every_pair() {
  // Every endpoint pair of every configuration has a path within the budget and no longer
  // than the router count; on the mesh the path is the Manhattan distance plus one.
  int bad = 0;
  for (int c = 0; c < ori::kNumConfigs; ++c) {
    const ori::Config& cfg = *ori::config_by_index(c);
    const int n = ori::num_routers(cfg);
    for (int s = 0; s < n; ++s) {
      for (int d = 0; d < n; ++d) {
        if (!ori::has_endpoint(cfg, s) || !ori::has_endpoint(cfg, d)) continue;
        const int len = ori_model_path_len(c, s, d);
        if (len < 1 || len > n) ++bad;
        if (cfg.topo == ori::Topo::kMesh) {
          const int dx = ori::coord_x(cfg, s) - ori::coord_x(cfg, d);
          const int dy = ori::coord_y(cfg, s) - ori::coord_y(cfg, d);
          const int manhattan = (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
          if (len != manhattan + 1) ++bad;
        }
        if (ori_model_latency_budget(c, s, d) != 2 * len + 4) ++bad;
      }
    }
  }
  expect_eq("bad endpoint-pair paths", bad, 0);
}

// Address decode at 4 KiB granularity (AXI network interface specification, "Address
// decode"): base and limit are page numbers, limit inclusive, lowest index wins, the start
// address of a burst decides; the reset maps in pages; byte addresses at the DPI.
void test_page_decode() {
  ori::axi::AddrMap m;
  const ori::axi::AxiConfig* edge = ori::axi::axi_config(0);
  const ori::axi::AxiConfig* hub = ori::axi::axi_config(2);
  expect_true("axi configs", edge != nullptr && hub != nullptr);
  if (edge == nullptr || hub == nullptr) return;
  m.reset(*edge);
  expect_eq("edge region 1 base page", static_cast<long>(m.region[1].base), 0x10000);
  expect_eq("edge region 1 limit page", static_cast<long>(m.region[1].limit), 0x1FFFF);
  expect_eq("edge 0x1FFFFFFF", m.match(0x1FFFFFFFull), 1);
  expect_eq("edge 0x80000000 misses", m.match(0x80000000ull), -1);
  m.reset(*hub);
  expect_eq("hub region 2 base page", static_cast<long>(m.region[2].base), 0x20000);
  expect_eq("hub region 2 dest", m.region[2].dest, 3);
  expect_eq("hub 0x30000000 misses", m.match(0x30000000ull), -1);
  // One page region 5 at page 0x40001, a three-page region 4 at 0x40000 - 0x40002 under it.
  m.region[4] = {0x40000, 0x40002, 9, true};
  m.region[5] = {0x40001, 0x40001, 10, true};
  expect_eq("first byte of the first page", m.match(0x40000000ull), 4);
  expect_eq("last byte of the last page", m.match(0x40002FFFull), 4);
  expect_eq("first byte after the limit", m.match(0x40003000ull), -1);
  expect_eq("byte before the base", m.match(0x3FFFFFFFull), -1);
  expect_eq("lowest index wins", m.match(0x40001800ull), 4);
  m.region[4].enable = false;
  expect_eq("disabled region skipped", m.match(0x40001800ull), 5);
  expect_eq("one-page region, next page", m.match(0x40002000ull), -1);
  m.region[5] = {0x40002, 0x40001, 10, true};
  expect_eq("base above limit matches nothing", m.match(0x40001000ull), -1);
  // A 16-beat INCR of 8 bytes that starts 128 bytes before the end of a page stays in it; one
  // that starts 120 bytes before it crosses and is SLVERR whatever the decode.
  m.region[6] = {0x50000, 0x50000, 11, true};
  expect_eq("burst in the last page", ori::axi::expect(*edge, m, 0x50000F80ull, 15, 3, 1, false),
            11);
  expect_eq("burst crossing out of the page",
            ori::axi::expect(*edge, m, 0x50000F88ull, 15, 3, 1, false), ori::axi::kExpectSlverr);
  expect_eq("burst in the page after the limit",
            ori::axi::expect(*edge, m, 0x50001000ull, 15, 3, 1, false), ori::axi::kExpectDecerr);
  // DPI: bytes in, pages stored; fields 0/1 bytes, 4/5 pages.
  ori_model_axi_reset_map(0);
  expect_eq("dpi set", ori_model_axi_set_region(0, 9, 0x92345000ll, 0x92346FFFll, 12, 1), 0);
  expect_eq("dpi base page", static_cast<long>(ori_model_axi_region(0, 9, 4)), 0x92345);
  expect_eq("dpi limit page", static_cast<long>(ori_model_axi_region(0, 9, 5)), 0x92346);
  expect_eq("dpi first byte", static_cast<long>(ori_model_axi_region(0, 9, 0)), 0x92345000L);
  expect_eq("dpi last byte", static_cast<long>(ori_model_axi_region(0, 9, 1)), 0x92346FFFL);
  expect_eq("dpi match last byte", ori_model_axi_match(0, 0x92346FFFll), 9);
  expect_eq("dpi miss after the limit", ori_model_axi_match(0, 0x92347000ll), -2);
  expect_eq("dpi expect", ori_model_axi_expect(0, 0x92346F80ll, 15, 3, 1, 0), 12);
  ori_model_axi_reset_map(0);
}

}  // namespace

// Torus (router specification, "Torus route computation"; architecture, "Torus with dateline
// VCs"): wraparound neighbours, minimal dimension order with ties to the positive direction,
// the dateline sub-VC step, and the channel dependency graph over (link, sub-VC), acyclic with
// datelines and cyclic without, on 4x4 and on other sizes.
ori::Config torus_of(int x, int y, ori::Routing order, bool dateline) {
  ori::Config cfg = *ori::config_by_index(kTorusXy);
  cfg.mesh_x = x;
  cfg.mesh_y = y;
  cfg.routing = order;
  cfg.has_ep.assign(static_cast<std::size_t>(x * y), true);
  cfg.dateline = dateline;
  return cfg;
}

void test_torus() {
  expect_eq("torus routers", ori_model_num_routers(kTorusXy), 16);
  expect_eq("torus sub-VCs", ori_model_subvcs(kTorusXy), 2);
  expect_eq("mesh sub-VCs", ori_model_subvcs(kEdgeXy), 1);
  expect_eq("torus 3 East wraps", ori_model_neighbor(kTorusXy, 3, kPortEast), 0);
  expect_eq("torus 0 West wraps", ori_model_neighbor(kTorusXy, 0, kPortWest), 3);
  expect_eq("torus 12 North wraps", ori_model_neighbor(kTorusXy, 12, kPortNorth), 0);
  expect_eq("torus 0 South wraps", ori_model_neighbor(kTorusXy, 0, kPortSouth), 12);
  expect_eq("torus 5 North", ori_model_neighbor(kTorusXy, 5, kPortNorth), 9);
  // Minimal per dimension: 0 -> 3 is one hop West over the wrap; 0 -> 2 a tie, East.
  expect_eq("torus XY 0->3", ori_model_route(kTorusXy, 0, kPortLocal, 3), kPortWest);
  expect_eq("torus XY 0->2 tie", ori_model_route(kTorusXy, 0, kPortLocal, 2), kPortEast);
  expect_eq("torus XY 1->3", ori_model_route(kTorusXy, 1, kPortLocal, 3), kPortEast);
  expect_eq("torus XY 3->1 tie", ori_model_route(kTorusXy, 3, kPortLocal, 1), kPortEast);
  expect_eq("torus XY 0->15", ori_model_route(kTorusXy, 0, kPortLocal, 15), kPortWest);
  expect_eq("torus XY 3->15 from East", ori_model_route(kTorusXy, 3, kPortEast, 15),
            kPortSouth);
  expect_eq("torus YX 0->15", ori_model_route(kTorusYx, 0, kPortLocal, 15), kPortSouth);
  expect_eq("torus XY 0->8 tie", ori_model_route(kTorusXy, 0, kPortLocal, 8), kPortNorth);
  expect_eq("torus XY 5 Local to 5", ori_model_route(kTorusXy, 5, kPortLocal, 5), -1);
  expect_eq("torus XY dst 16", ori_model_route(kTorusXy, 5, kPortLocal, 16), -1);
  // Path lengths: corner to corner 3 routers, the farthest pairs 5 (budget 14).
  expect_eq("torus len 0->15", ori_model_path_len(kTorusXy, 0, 15), 3);
  expect_eq("torus len 0->10", ori_model_path_len(kTorusXy, 0, 10), 5);
  expect_eq("torus budget 0->10", ori_model_latency_budget(kTorusXy, 0, 10), 14);
  int far = 0;
  for (int s = 0; s < 16; ++s) {
    for (int d = 0; d < 16; ++d) {
      const int len = ori_model_path_len(kTorusXy, s, d);
      if (len > far) far = len;
    }
  }
  expect_eq("torus farthest pair routers", far, 5);
  // VC step: injection on a dateline port gives sub-VC 1, elsewhere 0; straight on keeps it;
  // a turn starts again from the dateline of the new port; ejection keeps it.
  expect_eq("subvc 3 Local->East", ori_model_out_subvc(kTorusXy, 3, kPortLocal, 0, 0), 1);
  expect_eq("subvc 0 Local->West", ori_model_out_subvc(kTorusXy, 0, kPortLocal, 0, 3), 1);
  expect_eq("subvc 1 Local->East", ori_model_out_subvc(kTorusXy, 1, kPortLocal, 0, 2), 0);
  expect_eq("subvc 0 West->East s1", ori_model_out_subvc(kTorusXy, 0, kPortWest, 1, 1), 1);
  expect_eq("subvc 1 West->East s0", ori_model_out_subvc(kTorusXy, 1, kPortWest, 0, 2), 0);
  expect_eq("subvc 3 East->South s1 turn", ori_model_out_subvc(kTorusXy, 3, kPortEast, 1, 15),
            1);
  expect_eq("subvc 7 West->North s1 turn", ori_model_out_subvc(kTorusXy, 7, kPortWest, 1, 11),
            0);
  expect_eq("subvc eject s1", ori_model_out_subvc(kTorusXy, 3, kPortEast, 1, 3), 1);
  expect_eq("subvc eject s0", ori_model_out_subvc(kTorusXy, 3, kPortEast, 0, 3), 0);
  expect_eq("subvc mesh", ori_model_out_subvc(kEdgeXy, 3, kPortLocal, 0, 15), 0);
  expect_eq("subvc s_in out of range", ori_model_out_subvc(kTorusXy, 3, kPortEast, 2, 3), -1);
  expect_eq("eject 0->3", ori_model_eject_subvc(kTorusXy, 0, 3), 1);
  expect_eq("eject 2->0", ori_model_eject_subvc(kTorusXy, 2, 0), 1);
  expect_eq("eject 0->15", ori_model_eject_subvc(kTorusXy, 0, 15), 1);
  expect_eq("eject 0->10", ori_model_eject_subvc(kTorusXy, 0, 10), 0);
  expect_eq("eject 2->9", ori_model_eject_subvc(kTorusXy, 2, 9), 0);
  expect_eq("datelines 0->15", ori_model_dateline_dims(kTorusXy, 0, 15), 3);
  expect_eq("datelines 2->8", ori_model_dateline_dims(kTorusXy, 2, 8), 1);
  expect_eq("datelines 5->10", ori_model_dateline_dims(kTorusXy, 5, 10), 0);
  expect_eq("datelines 14->2", ori_model_dateline_dims(kTorusXy, 14, 2), 2);
  expect_eq("datelines mesh", ori_model_dateline_dims(kEdgeXy, 0, 15), 0);
  // Dependency graph of every model configuration: acyclic (the shipped ones and the ring).
  for (int c = 0; c < ori::kNumConfigs; ++c) {
    expect_eq("check config " + std::to_string(c), ori_model_check_tables(c), 1);
  }
  // Every path: minimal per dimension, at most one dateline crossing per dimension, sub-VC 1
  // only after the crossing and until the turn.
  int bad = 0;
  for (int x = 3; x <= 6; ++x) {
    for (int y = 3; y <= 5; ++y) {
      for (ori::Routing order : {ori::Routing::kXy, ori::Routing::kYx}) {
        const ori::Config cfg = torus_of(x, y, order, true);
        const std::string name = "torus " + std::to_string(x) + "x" + std::to_string(y) +
                                 (order == ori::Routing::kXy ? " XY" : " YX");
        const ori::CheckResult with = ori::check_tables(cfg, nullptr);
        expect_true(name + " acyclic with datelines", with.ok);
        const ori::Config bare = torus_of(x, y, order, false);
        const ori::CheckResult without = ori::check_tables(bare, nullptr);
        // With three routers in a dimension a minimal path takes one hop in it, so no channel of
        // the dimension waits on another: only from four up do the rings close into a cycle.
        if (x >= 4 || y >= 4) {
          expect_true(name + " cycle reported without datelines",
                      !without.ok && has_error(without, "cycle"));
        } else {
          expect_true(name + " acyclic without datelines (one hop per dimension)", without.ok);
        }
        const int n = x * y;
        for (int s = 0; s < n; ++s) {
          for (int d = 0; d < n; ++d) {
            std::vector<ori::Hop> hops;
            int ej = -1;
            if (!ori::path_hops(cfg, nullptr, s, d, &hops, &ej)) {
              ++bad;
              continue;
            }
            auto ring = [](int k, int a, int b) {
              const int dp = (b - a + k) % k;
              return dp < k - dp ? dp : k - dp;
            };
            const int want = ring(x, ori::coord_x(cfg, s), ori::coord_x(cfg, d)) +
                             ring(y, ori::coord_y(cfg, s), ori::coord_y(cfg, d));
            if (static_cast<int>(hops.size()) != want) ++bad;
            int crossings[2] = {0, 0};
            int prev_dim = -1;
            int prev_sub = 0;
            for (const ori::Hop& h : hops) {
              const int dim = (h.port == kPortEast || h.port == kPortWest) ? 0 : 1;
              const bool line = ori::is_dateline(cfg, h.router, h.port);
              if (line) ++crossings[dim];
              const int want_sub = (dim == prev_dim ? prev_sub : 0) | (line ? 1 : 0);
              if (h.subvc != want_sub) ++bad;
              prev_dim = dim;
              prev_sub = h.subvc;
            }
            if (crossings[0] > 1 || crossings[1] > 1) ++bad;
            if (ej != (hops.empty() ? 0 : hops.back().subvc)) ++bad;
          }
        }
      }
    }
  }
  expect_eq("bad torus paths", bad, 0);
}

int main() {
  test_sizes();
  test_topology();
  test_dimension_order();
  test_hub_tables();
  test_ring6_tables();
  test_illegal_tables();
  test_every_pair();
  test_torus();
  test_page_decode();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
