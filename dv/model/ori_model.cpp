// ori_model.cpp: reference model of Oriole-NoC routing; see ori_model.h and doc/model.rst.
#include "ori_model.h"

#include <array>
#include <climits>
#include <cstddef>
#include <deque>
#include <string>
#include <vector>

namespace ori {

namespace {

constexpr int kInf = INT_MAX / 4;

std::vector<bool> endpoints(int n, const std::vector<int>& with_ep) {
  std::vector<bool> ep(static_cast<std::size_t>(n), false);
  for (int r : with_ep) ep[static_cast<std::size_t>(r)] = true;
  return ep;
}

std::vector<bool> all_endpoints(int n) {
  return std::vector<bool>(static_cast<std::size_t>(n), true);
}

const std::vector<Config>& configs() {
  static const std::vector<Config> list = {
      {0, "edge-compute, 4x4 mesh, XY", Topo::kMesh, Routing::kXy, 4, 4, 0, all_endpoints(16)},
      {1, "edge-compute, 4x4 mesh, YX", Topo::kMesh, Routing::kYx, 4, 4, 0, all_endpoints(16)},
      // Sensor hub: ring 0-1-2-3 bridged (0.South to 4.West) to the 2x2 mesh 4-7; routers 0
      // and 4 carry no endpoint.
      {2, "sensor hub, ring of 4 bridged to a 2x2 mesh, up-down", Topo::kHybrid,
       Routing::kUpdown, 2, 2, 4, endpoints(8, {1, 2, 3, 5, 6, 7})},
      {3, "test ring of 6, up-down", Topo::kRing, Routing::kUpdown, 0, 0, 6, all_endpoints(6)},
      // Edge-compute torus (architecture, "Torus with dateline VCs"): 4x4 with wraparound
      // links, two sub-VCs per class; 5 is the same torus with YX order.
      {4, "edge-compute torus, 4x4, XY", Topo::kTorus, Routing::kXy, 4, 4, 0, all_endpoints(16)},
      {5, "torus, 4x4, YX", Topo::kTorus, Routing::kYx, 4, 4, 0, all_endpoints(16)},
  };
  return list;
}

bool valid_router(const Config& cfg, int router) {
  return router >= 0 && router < num_routers(cfg);
}

bool is_ring_router(const Config& cfg, int router) {
  return (cfg.topo == Topo::kRing || cfg.topo == Topo::kHybrid) && router >= 0 &&
         router < cfg.ring_size;
}

// One step of a walk: the route, ignoring whether in_port exists when check_in is false (a
// walk may start at a router without an endpoint).
int route_step(const Config& cfg, const Tables* tables, int router, int in_port, int dst,
               bool check_in) {
  if (!valid_router(cfg, router) || in_port < 0 || in_port >= kNumPorts) return -1;
  if (check_in && !port_present(cfg, router, in_port)) return -1;
  if (dst < 0 || dst >= num_routers(cfg)) return -1;
  int out = -1;
  if (cfg.routing == Routing::kUpdown) {
    if (tables == nullptr || tables->n != num_routers(cfg)) return -1;
    int phase = tables->label(router, in_port);
    if (phase != kPhaseUp && phase != kPhaseDown) return -1;
    const Entry& e = tables->at(router, dst, phase);
    if (!e.valid) return -1;
    out = e.port;
  } else {
    out = dor_port(cfg, router, dst);
  }
  if (out < 0 || out >= kNumPorts) return -1;
  if (!port_present(cfg, router, out)) return -1;
  if (out == in_port) return -1;
  return out;
}

// Walk from src (injected at Local on sub-VC 0, up phase) toward dst. Returns the routers on
// the path, or -1; the router-to-router channels used ((router * kNumPorts + out port) * 2 +
// sub-VC) go to channels, the ejection sub-VC to eject_subvc.
int walk(const Config& cfg, const Tables* tables, int src, int dst, std::vector<int>* channels,
         int* eject_subvc) {
  if (!valid_router(cfg, src) || !valid_router(cfg, dst)) return -1;
  if (eject_subvc != nullptr) *eject_subvc = 0;
  if (src == dst) return 1;
  const int n = num_routers(cfg);
  int router = src;
  int in_port = kPortLocal;
  int subvc = 0;
  int count = 1;
  bool first = true;
  while (count <= n) {
    int out = route_step(cfg, tables, router, in_port, dst, !first);
    first = false;
    if (out < 0) return -1;
    subvc = out_subvc(cfg, router, in_port, subvc, out);
    if (subvc < 0) return -1;
    if (out == kPortLocal) {
      if (eject_subvc != nullptr) *eject_subvc = subvc;
      return (router == dst) ? count : -1;
    }
    if (channels != nullptr) channels->push_back((router * kNumPorts + out) * 2 + subvc);
    int next = neighbor(cfg, router, out);
    in_port = neighbor_port(cfg, router, out);
    router = next;
    ++count;
  }
  return -1;  // longer than the router count: the tables loop
}

// Torus step in one dimension of k routers from a to b: +1 positive, -1 negative, 0 done.
int torus_dir(int k, int a, int b) {
  const int dp = (b >= a) ? b - a : b - a + k;
  if (dp == 0) return 0;
  return (2 * dp <= k) ? 1 : -1;
}

std::string pair_text(int src, int dst) {
  return std::to_string(src) + " -> " + std::to_string(dst);
}

}  // namespace

const char* port_name(int port) {
  static const char* const names[kNumPorts] = {"Local", "North", "East", "South", "West"};
  if (port < 0 || port >= kNumPorts) return "none";
  return names[port];
}

const Config* config_by_index(int index) {
  if (index < 0 || index >= kNumConfigs) return nullptr;
  return &configs()[static_cast<std::size_t>(index)];
}

int num_routers(const Config& cfg) {
  switch (cfg.topo) {
    case Topo::kMesh:
    case Topo::kTorus:
      return cfg.mesh_x * cfg.mesh_y;
    case Topo::kRing:
      return cfg.ring_size;
    case Topo::kHybrid:
      return cfg.ring_size + cfg.mesh_x * cfg.mesh_y;
  }
  return 0;
}

int mesh_base(const Config& cfg) { return cfg.topo == Topo::kHybrid ? cfg.ring_size : 0; }

bool is_mesh_router(const Config& cfg, int router) {
  if (!valid_router(cfg, router)) return false;
  if (cfg.topo == Topo::kMesh || cfg.topo == Topo::kTorus) return true;
  if (cfg.topo == Topo::kHybrid) return router >= cfg.ring_size;
  return false;
}

int coord_x(const Config& cfg, int router) {
  if (!is_mesh_router(cfg, router)) return 0;
  return (router - mesh_base(cfg)) % cfg.mesh_x;
}

int coord_y(const Config& cfg, int router) {
  if (!is_mesh_router(cfg, router)) return 0;
  return (router - mesh_base(cfg)) / cfg.mesh_x;
}

bool has_endpoint(const Config& cfg, int router) {
  return valid_router(cfg, router) && cfg.has_ep[static_cast<std::size_t>(router)];
}

int neighbor(const Config& cfg, int router, int port) {
  if (!valid_router(cfg, router)) return -1;
  if (is_mesh_router(cfg, router)) {
    const int x = coord_x(cfg, router);
    const int y = coord_y(cfg, router);
    const int base = mesh_base(cfg);
    if (cfg.topo == Topo::kTorus) {
      // Wraparound links in both dimensions (network specification).
      switch (port) {
        case kPortNorth:
          return ((y + 1) % cfg.mesh_y) * cfg.mesh_x + x;
        case kPortSouth:
          return ((y + cfg.mesh_y - 1) % cfg.mesh_y) * cfg.mesh_x + x;
        case kPortEast:
          return y * cfg.mesh_x + (x + 1) % cfg.mesh_x;
        case kPortWest:
          return y * cfg.mesh_x + (x + cfg.mesh_x - 1) % cfg.mesh_x;
        default:
          return -1;
      }
    }
    switch (port) {
      case kPortNorth:
        return (y + 1 < cfg.mesh_y) ? base + (y + 1) * cfg.mesh_x + x : -1;
      case kPortSouth:
        return (y > 0) ? base + (y - 1) * cfg.mesh_x + x : -1;
      case kPortEast:
        return (x + 1 < cfg.mesh_x) ? base + y * cfg.mesh_x + x + 1 : -1;
      case kPortWest:
        if (x > 0) return base + y * cfg.mesh_x + x - 1;
        // Hybrid bridge: the first mesh router's West port faces ring router 0.
        if (cfg.topo == Topo::kHybrid && router == base) return 0;
        return -1;
      default:
        return -1;
    }
  }
  if (is_ring_router(cfg, router)) {
    switch (port) {
      case kPortEast:
        return (router + 1 == cfg.ring_size) ? 0 : router + 1;
      case kPortWest:
        return (router == 0) ? cfg.ring_size - 1 : router - 1;
      case kPortSouth:
        // Hybrid bridge: ring router 0's South port faces the first mesh router.
        return (cfg.topo == Topo::kHybrid && router == 0) ? mesh_base(cfg) : -1;
      default:
        return -1;
    }
  }
  return -1;
}

int neighbor_port(const Config& cfg, int router, int port) {
  if (neighbor(cfg, router, port) < 0) return -1;
  const bool hybrid = cfg.topo == Topo::kHybrid;
  switch (port) {
    case kPortNorth:
      return kPortSouth;
    case kPortSouth:
      return (hybrid && router == 0) ? kPortWest : kPortNorth;
    case kPortEast:
      return kPortWest;
    case kPortWest:
      return (hybrid && router == mesh_base(cfg)) ? kPortSouth : kPortEast;
    default:
      return -1;
  }
}

bool port_present(const Config& cfg, int router, int port) {
  if (!valid_router(cfg, router) || port < 0 || port >= kNumPorts) return false;
  if (port == kPortLocal) return has_endpoint(cfg, router);
  return neighbor(cfg, router, port) >= 0;
}

int dor_port(const Config& cfg, int router, int dst) {
  if (!is_mesh_router(cfg, router) || !is_mesh_router(cfg, dst)) return -1;
  int dx = coord_x(cfg, dst) - coord_x(cfg, router);
  int dy = coord_y(cfg, dst) - coord_y(cfg, router);
  if (cfg.topo == Topo::kTorus) {
    dx = torus_dir(cfg.mesh_x, coord_x(cfg, router), coord_x(cfg, dst));
    dy = torus_dir(cfg.mesh_y, coord_y(cfg, router), coord_y(cfg, dst));
  }
  const int port_x = dx > 0 ? kPortEast : (dx < 0 ? kPortWest : -1);
  const int port_y = dy > 0 ? kPortNorth : (dy < 0 ? kPortSouth : -1);
  if (cfg.routing == Routing::kXy) {
    if (port_x >= 0) return port_x;
    if (port_y >= 0) return port_y;
  } else if (cfg.routing == Routing::kYx) {
    if (port_y >= 0) return port_y;
    if (port_x >= 0) return port_x;
  } else {
    return -1;
  }
  return kPortLocal;
}

int subvcs(const Config& cfg) { return cfg.topo == Topo::kTorus ? 2 : 1; }

bool is_dateline(const Config& cfg, int router, int port) {
  if (cfg.topo != Topo::kTorus || !valid_router(cfg, router)) return false;
  const int x = coord_x(cfg, router);
  const int y = coord_y(cfg, router);
  switch (port) {
    case kPortEast:
      return x == cfg.mesh_x - 1;
    case kPortWest:
      return x == 0;
    case kPortNorth:
      return y == cfg.mesh_y - 1;
    case kPortSouth:
      return y == 0;
    default:
      return false;
  }
}

int out_subvc(const Config& cfg, int router, int in_port, int s_in, int out_port) {
  if (!valid_router(cfg, router) || in_port < 0 || in_port >= kNumPorts || out_port < 0 ||
      out_port >= kNumPorts || s_in < 0 || s_in >= subvcs(cfg)) {
    return -1;
  }
  if (cfg.topo != Topo::kTorus || !cfg.dateline) return 0;
  if (out_port == kPortLocal) return s_in;
  const int line = is_dateline(cfg, router, out_port) ? 1 : 0;
  // Continuing the input's dimension and direction: the input faces the opposite side.
  const bool straight = (in_port == kPortWest && out_port == kPortEast) ||
                        (in_port == kPortEast && out_port == kPortWest) ||
                        (in_port == kPortSouth && out_port == kPortNorth) ||
                        (in_port == kPortNorth && out_port == kPortSouth);
  return straight ? (s_in | line) : line;
}

std::vector<int> bfs_levels(const Config& cfg) {
  const int n = num_routers(cfg);
  std::vector<int> level(static_cast<std::size_t>(n), kInf);
  if (n == 0) return level;
  std::deque<int> queue;
  level[0] = 0;
  queue.push_back(0);
  while (!queue.empty()) {
    int r = queue.front();
    queue.pop_front();
    for (int p = 1; p < kNumPorts; ++p) {
      int m = neighbor(cfg, r, p);
      if (m >= 0 && level[static_cast<std::size_t>(m)] == kInf) {
        level[static_cast<std::size_t>(m)] = level[static_cast<std::size_t>(r)] + 1;
        queue.push_back(m);
      }
    }
  }
  return level;
}

bool is_up_link(const std::vector<int>& level, int a, int b) {
  const int la = level[static_cast<std::size_t>(a)];
  const int lb = level[static_cast<std::size_t>(b)];
  return lb < la || (lb == la && b < a);
}

int link_in_phase(const Config& cfg, const std::vector<int>& level, int router, int in_port) {
  if (in_port == kPortLocal) return kPhaseUp;
  const int from = neighbor(cfg, router, in_port);
  if (from < 0) return kPhaseUp;
  return is_up_link(level, from, router) ? kPhaseUp : kPhaseDown;
}

Tables build_updown_tables(const Config& cfg) {
  Tables t;
  const int n = num_routers(cfg);
  t.n = n;
  t.entries.assign(static_cast<std::size_t>(n * n * 2), Entry{false, kPortLocal});
  t.labels.assign(static_cast<std::size_t>(n * kNumPorts), kPhaseUp);
  const std::vector<int> level = bfs_levels(cfg);
  for (int r = 0; r < n; ++r) {
    for (int p = 0; p < kNumPorts; ++p) t.label(r, p) = link_in_phase(cfg, level, r, p);
  }
  for (int d = 0; d < n; ++d) {
    // A legal path ends in the destination's Local port: no endpoint, no path.
    if (!has_endpoint(cfg, d)) continue;
    // dist[r][phase]: fewest hops of a legal path from router r entered in that phase.
    std::vector<std::array<int, 2>> dist(static_cast<std::size_t>(n), {kInf, kInf});
    dist[static_cast<std::size_t>(d)] = {0, 0};
    bool changed = true;
    while (changed) {
      changed = false;
      for (int r = 0; r < n; ++r) {
        if (r == d) continue;
        for (int ph = kPhaseUp; ph <= kPhaseDown; ++ph) {
          for (int p = 1; p < kNumPorts; ++p) {
            const int m = neighbor(cfg, r, p);
            if (m < 0) continue;
            const bool up = is_up_link(level, r, m);
            if (ph == kPhaseDown && up) continue;  // no down-to-up turn
            const int next_ph = up ? kPhaseUp : kPhaseDown;
            const int via = dist[static_cast<std::size_t>(m)][static_cast<std::size_t>(next_ph)];
            int& here = dist[static_cast<std::size_t>(r)][static_cast<std::size_t>(ph)];
            if (via < kInf && via + 1 < here) {
              here = via + 1;
              changed = true;
            }
          }
        }
      }
    }
    for (int r = 0; r < n; ++r) {
      for (int ph = kPhaseUp; ph <= kPhaseDown; ++ph) {
        Entry& e = t.at(r, d, ph);
        if (r == d) {
          e = Entry{true, kPortLocal};
          continue;
        }
        const int best = dist[static_cast<std::size_t>(r)][static_cast<std::size_t>(ph)];
        if (best >= kInf) continue;
        // Lowest port number among first hops of shortest legal paths.
        for (int p = 1; p < kNumPorts; ++p) {
          const int m = neighbor(cfg, r, p);
          if (m < 0) continue;
          const bool up = is_up_link(level, r, m);
          if (ph == kPhaseDown && up) continue;
          const int next_ph = up ? kPhaseUp : kPhaseDown;
          const int via = dist[static_cast<std::size_t>(m)][static_cast<std::size_t>(next_ph)];
          if (via < kInf && via + 1 == best) {
            e = Entry{true, p};
            break;
          }
        }
      }
    }
  }
  return t;
}

int route(const Config& cfg, const Tables* tables, int router, int in_port, int dst) {
  return route_step(cfg, tables, router, in_port, dst, true);
}

int path_len(const Config& cfg, const Tables* tables, int src, int dst) {
  return walk(cfg, tables, src, dst, nullptr, nullptr);
}

bool path_hops(const Config& cfg, const Tables* tables, int src, int dst, std::vector<Hop>* hops,
               int* eject_subvc) {
  std::vector<int> channels;
  const int len = walk(cfg, tables, src, dst, &channels, eject_subvc);
  if (len < 0) return false;
  if (hops != nullptr) {
    hops->clear();
    for (int ch : channels) hops->push_back(Hop{ch / 2 / kNumPorts, (ch / 2) % kNumPorts, ch % 2});
  }
  return true;
}

int latency_budget(const Config& cfg, const Tables* tables, int src, int dst) {
  const int len = path_len(cfg, tables, src, dst);
  return len < 0 ? -1 : 2 * len + 4;
}

CheckResult check_tables(const Config& cfg, const Tables* tables) {
  CheckResult res;
  auto fail = [&res](const std::string& text) {
    res.ok = false;
    res.errors.push_back(text);
  };
  const int n = num_routers(cfg);
  const bool updown = cfg.routing == Routing::kUpdown;
  if (updown) {
    if (tables == nullptr || tables->n != n ||
        tables->entries.size() != static_cast<std::size_t>(n * n * 2) ||
        tables->labels.size() != static_cast<std::size_t>(n * kNumPorts)) {
      fail("tables missing or not sized for the configuration");
      return res;
    }
    const std::vector<int> level = bfs_levels(cfg);
    for (int r = 0; r < n; ++r) {
      for (int i = 0; i < kNumPorts; ++i) {
        const int orient = link_in_phase(cfg, level, r, i);
        const int label = tables->label(r, i);
        if (label != orient) {
          fail("router " + std::to_string(r) + " input " + port_name(i) +
               ": phase label differs from the link orientation");
        }
        // Turn check on every input a packet can arrive on over a down link.
        if (i == kPortLocal || !port_present(cfg, r, i) || orient != kPhaseDown) continue;
        if (label != kPhaseUp && label != kPhaseDown) continue;
        for (int d = 0; d < n; ++d) {
          const Entry& e = tables->at(r, d, label);
          if (!e.valid || e.port == kPortLocal || !port_present(cfg, r, e.port)) continue;
          if (is_up_link(level, r, neighbor(cfg, r, e.port))) {
            fail("router " + std::to_string(r) + " input " + port_name(i) + " dest " +
                 std::to_string(d) + ": down-to-up turn to " + port_name(e.port));
          }
        }
      }
    }
  }
  // Walk every endpoint to every other router. Endpoint destinations must be reached; every
  // walk's consecutive channels are edges of the channel dependency graph.
  const int num_ch = n * kNumPorts * 2;
  std::vector<std::vector<int>> deps(static_cast<std::size_t>(num_ch));
  for (int s = 0; s < n; ++s) {
    if (!has_endpoint(cfg, s)) continue;
    for (int d = 0; d < n; ++d) {
      if (d == s) continue;
      std::vector<int> channels;
      const int len = walk(cfg, tables, s, d, &channels, nullptr);
      if (len < 0 && has_endpoint(cfg, d)) {
        fail("endpoint pair " + pair_text(s, d) + " not reached");
      }
      for (std::size_t k = 1; k < channels.size(); ++k) {
        deps[static_cast<std::size_t>(channels[k - 1])].push_back(channels[k]);
      }
    }
  }
  // Cycle search, iterative depth-first with white (0), on stack (1), done (2).
  std::vector<int> color(static_cast<std::size_t>(num_ch), 0);
  bool cyclic = false;
  for (int start = 0; start < num_ch && !cyclic; ++start) {
    if (color[static_cast<std::size_t>(start)] != 0) continue;
    std::vector<std::pair<int, std::size_t>> stack;
    stack.emplace_back(start, 0);
    color[static_cast<std::size_t>(start)] = 1;
    while (!stack.empty() && !cyclic) {
      auto& top = stack.back();
      const auto& out = deps[static_cast<std::size_t>(top.first)];
      if (top.second < out.size()) {
        const int next = out[top.second++];
        if (color[static_cast<std::size_t>(next)] == 1) {
          cyclic = true;
        } else if (color[static_cast<std::size_t>(next)] == 0) {
          color[static_cast<std::size_t>(next)] = 1;
          stack.emplace_back(next, 0);
        }
      } else {
        color[static_cast<std::size_t>(top.first)] = 2;
        stack.pop_back();
      }
    }
  }
  if (cyclic) fail("channel dependency graph has a cycle");
  return res;
}

const Model* model_by_index(int index) {
  static const std::vector<Model> models = [] {
    std::vector<Model> list;
    for (int i = 0; i < kNumConfigs; ++i) {
      Model m;
      m.cfg = config_by_index(i);
      if (m.cfg->routing == Routing::kUpdown) m.tables = build_updown_tables(*m.cfg);
      list.push_back(m);
    }
    return list;
  }();
  if (index < 0 || index >= kNumConfigs) return nullptr;
  return &models[static_cast<std::size_t>(index)];
}

}  // namespace ori
