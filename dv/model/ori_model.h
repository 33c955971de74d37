// ori_model.h: reference model of Oriole-NoC routing (doc/model.rst).
//
// Written from the specification (architecture, network and router documents), never from
// the RTL. It describes the configurations itself, derives the topology (neighbours and facing
// ports), computes dimension-order routes (mesh and torus, with the torus's dateline sub-VC
// step) and the up-down tables with their input-port phase labels, checks the channel
// dependency graph of every configuration over (link, physical VC) and gives path lengths and
// the latency budget.
//
// Port numbering is the RTL's: Local 0, North 1 (+y), East 2 (+x), South 3, West 4.
#ifndef ORI_MODEL_H
#define ORI_MODEL_H

#include <string>
#include <vector>

namespace ori {

constexpr int kNumPorts = 5;

enum Port : int {
  kPortLocal = 0,
  kPortNorth = 1,
  kPortEast = 2,
  kPortSouth = 3,
  kPortWest = 4
};

enum Phase : int {
  kPhaseUp = 0,
  kPhaseDown = 1
};

enum class Topo { kMesh, kRing, kHybrid, kTorus };
enum class Routing { kXy, kYx, kUpdown };

// Configuration description, index 0..5 of doc/model.rst.
struct Config {
  int index;
  const char* name;
  Topo topo;
  Routing routing;
  int mesh_x;     // mesh columns (mesh, hybrid)
  int mesh_y;     // mesh rows (mesh, hybrid)
  int ring_size;  // ring routers (ring, hybrid)
  std::vector<bool> has_ep;  // endpoint present, per router
  // Torus only: the dateline sub-VC step (router specification, "Torus route computation").
  // false only in the self test's torus without datelines, whose dependency graph is cyclic.
  bool dateline = true;
};

constexpr int kNumConfigs = 6;
// Torus configurations of the model: 4 the edge-compute torus (4x4, XY), 5 the same with YX.
constexpr int kCfgTorusXy = 4;
constexpr int kCfgTorusYx = 5;

// nullptr when the index is out of range.
const Config* config_by_index(int index);

// ---------------------------------------------------------------------------------------------
// Topology
// ---------------------------------------------------------------------------------------------
int num_routers(const Config& cfg);
int mesh_base(const Config& cfg);
bool is_mesh_router(const Config& cfg, int router);
int coord_x(const Config& cfg, int router);  // 0 for ring routers
int coord_y(const Config& cfg, int router);
// Router neighbour through a port, -1 when the port has no router neighbour (Local: -1).
int neighbor(const Config& cfg, int router, int port);
// Port of the neighbour that faces back to this router, -1 without a neighbour.
int neighbor_port(const Config& cfg, int router, int port);
// Port present at the router: a link to a neighbour, or Local where an endpoint is.
bool port_present(const Config& cfg, int router, int port);
bool has_endpoint(const Config& cfg, int router);

// ---------------------------------------------------------------------------------------------
// Dimension-order routing (mesh): output port toward dst, Local when dst == router.
// ---------------------------------------------------------------------------------------------
// On the torus: minimal per dimension, ties to the positive direction (router specification,
// "Torus route computation").
int dor_port(const Config& cfg, int router, int dst);

// Sub-VC (0 or 1) of the output VC of a head flit on in_port with input sub-VC s_in routed to
// out_port (router specification, "Torus route computation"): Local keeps s_in; continuing the
// input's dimension and direction gives s_in OR dateline(out); injection or a turn gives
// dateline(out). Always 0 off the torus and on a torus without datelines; -1 for arguments out
// of range.
int out_subvc(const Config& cfg, int router, int in_port, int s_in, int out_port);
// Dateline output port: East at x == mesh_x-1, West at x == 0, North at y == mesh_y-1, South
// at y == 0 (torus only).
bool is_dateline(const Config& cfg, int router, int port);
// Sub-VCs per class: 2 on the torus, 1 otherwise.
int subvcs(const Config& cfg);

// ---------------------------------------------------------------------------------------------
// Up-down tables
// ---------------------------------------------------------------------------------------------
struct Entry {
  bool valid;
  int port;
  bool operator==(const Entry& o) const { return valid == o.valid && port == o.port; }
};

// Tables of one configuration: entry[router][dst][phase] and the phase label of each input.
struct Tables {
  int n = 0;
  std::vector<Entry> entries;  // index (router * n + dst) * 2 + phase
  std::vector<int> labels;     // index router * kNumPorts + port
  Entry& at(int router, int dst, int phase) { return entries[(router * n + dst) * 2 + phase]; }
  const Entry& at(int router, int dst, int phase) const {
    return entries[(router * n + dst) * 2 + phase];
  }
  int& label(int router, int port) { return labels[router * kNumPorts + port]; }
  int label(int router, int port) const { return labels[router * kNumPorts + port]; }
};

// Breadth-first distance of each router from the root, router 0.
std::vector<int> bfs_levels(const Config& cfg);
// True when the link from router a to its neighbour b is travelled upward: b has the lower
// level, or the same level and the lower router index.
bool is_up_link(const std::vector<int>& level, int a, int b);
// Orientation of the link that arrives at router through in_port: kPhaseDown when travelled
// downward, kPhaseUp otherwise (Local and absent ports: up).
int link_in_phase(const Config& cfg, const std::vector<int>& level, int router, int in_port);
// Default tables: first hop of a shortest legal path, ties by lowest port number.
Tables build_updown_tables(const Config& cfg);

// ---------------------------------------------------------------------------------------------
// Routing function of a router (router specification, "Route computation"): output port of a
// head flit that arrives on in_port for dst, or -1 for a route error. tables is used for
// up-down configurations and ignored for dimension order.
// ---------------------------------------------------------------------------------------------
int route(const Config& cfg, const Tables* tables, int router, int in_port, int dst);

// One hop of a walk: router, output port and sub-VC of the channel used.
struct Hop {
  int router;
  int port;
  int subvc;
};
// The router-to-router hops of the path from src (injected at Local on sub-VC 0) to dst; false
// when the walk meets a route error or does not arrive within the router count. eject_subvc
// (may be null) is the sub-VC the packet is ejected on.
bool path_hops(const Config& cfg, const Tables* tables, int src, int dst, std::vector<Hop>* hops,
               int* eject_subvc);

// Routers on the path from src to dst, both included (1 when src == dst); -1 when the walk
// meets a route error or does not arrive within the router count.
int path_len(const Config& cfg, const Tables* tables, int src, int dst);
// Zero-load head-flit latency budget: 2 per router plus 4; -1 without a path.
int latency_budget(const Config& cfg, const Tables* tables, int src, int dst);

// ---------------------------------------------------------------------------------------------
// Legality check (doc/model.rst): phase labels as the link orientation, no down-to-up turn,
// every endpoint reaches every other endpoint by following the tables, acyclic channel
// dependency graph. For dimension order the last two parts are checked on dor_port. The
// channels of the graph are (link, sub-VC): every route with its VC step, so on the torus the
// dateline sub-VCs; one class is checked, since classes never share a VC and every class
// routes alike.
// ---------------------------------------------------------------------------------------------
struct CheckResult {
  bool ok = true;
  std::vector<std::string> errors;
};
CheckResult check_tables(const Config& cfg, const Tables* tables);

// Cached model of a configuration index: its description and default tables.
struct Model {
  const Config* cfg;
  Tables tables;  // empty (n == 0) for dimension-order configurations
  const Tables* tables_or_null() const { return tables.n > 0 ? &tables : nullptr; }
};
// nullptr when the index is out of range.
const Model* model_by_index(int index);

const char* port_name(int port);

}  // namespace ori

#endif  // ORI_MODEL_H
