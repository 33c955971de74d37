// ori_model_dpi.cpp: DPI-C functions of the reference model (doc/model.rst, "DPI functions").
// Compile together with ori_model.cpp, for example as sources on the verilator command line.
// Every function returns -1 for an argument out of range (configuration index, router, port,
// destination or phase).
#include <vector>

#include "ori_model.h"

namespace {

const ori::Model* model_of(int cfg) { return ori::model_by_index(cfg); }

bool router_ok(const ori::Model* m, int router) {
  return router >= 0 && router < ori::num_routers(*m->cfg);
}

}  // namespace

extern "C" {

int ori_model_num_routers(int cfg) {
  const ori::Model* m = model_of(cfg);
  return m == nullptr ? -1 : ori::num_routers(*m->cfg);
}

int ori_model_neighbor(int cfg, int router, int port) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  return ori::neighbor(*m->cfg, router, port);
}

// Output port (0..4) of a head flit at router arriving on in_port for dst; -1: route error.
int ori_model_route(int cfg, int router, int in_port, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  return ori::route(*m->cfg, m->tables_or_null(), router, in_port, dst);
}

// Routers on the path src..dst, both included (1 when src == dst); -1 without a path.
int ori_model_path_len(int cfg, int src, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  return ori::path_len(*m->cfg, m->tables_or_null(), src, dst);
}

// Table entry {valid, port[2:0]} as an integer, -1 for dimension-order configurations.
int ori_model_table_entry(int cfg, int router, int dst, int phase) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr || m->tables.n == 0) return -1;
  if (!router_ok(m, router) || !router_ok(m, dst)) return -1;
  if (phase != ori::kPhaseUp && phase != ori::kPhaseDown) return -1;
  const ori::Entry& e = m->tables.at(router, dst, phase);
  return (e.valid ? 8 : 0) | (e.port & 7);
}

// Phase label of an input port: 0 up, 1 down; 0 for every port of a dimension-order
// configuration (no tables), as the RTL's RouteTblNone.
int ori_model_in_phase(int cfg, int router, int port) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr || !router_ok(m, router) || port < 0 || port >= ori::kNumPorts) return -1;
  if (m->tables.n == 0) return ori::kPhaseUp;
  return m->tables.label(router, port);
}

// 1 when the tables pass the legality check (dimension order: reachability and channel
// dependency graph of the routing function), 0 otherwise.
int ori_model_check_tables(int cfg) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  return ori::check_tables(*m->cfg, m->tables_or_null()).ok ? 1 : 0;
}

// Zero-load head-flit latency budget of the requirements: 2 per router plus 4.
int ori_model_latency_budget(int cfg, int src, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  return ori::latency_budget(*m->cfg, m->tables_or_null(), src, dst);
}

// Sub-VC (0 or 1) of the output VC of a head flit at router on in_port with input sub-VC s_in
// for dst (the torus's dateline step; 0 off the torus); -1 for a route error.
int ori_model_out_subvc(int cfg, int router, int in_port, int s_in, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  const int out = ori::route(*m->cfg, m->tables_or_null(), router, in_port, dst);
  if (out < 0) return -1;
  return ori::out_subvc(*m->cfg, router, in_port, s_in, out);
}

// Sub-VC a packet from src to dst is ejected on; -1 without a path.
int ori_model_eject_subvc(int cfg, int src, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  int s = 0;
  if (!ori::path_hops(*m->cfg, m->tables_or_null(), src, dst, nullptr, &s)) return -1;
  return s;
}

// Datelines the path from src to dst crosses: bit 0 the x dimension's (an East or West hop on
// a dateline port), bit 1 the y dimension's; 0 off the torus, -1 without a path.
int ori_model_dateline_dims(int cfg, int src, int dst) {
  const ori::Model* m = model_of(cfg);
  if (m == nullptr) return -1;
  std::vector<ori::Hop> hops;
  if (!ori::path_hops(*m->cfg, m->tables_or_null(), src, dst, &hops, nullptr)) return -1;
  int dims = 0;
  for (const ori::Hop& h : hops) {
    if (!ori::is_dateline(*m->cfg, h.router, h.port)) continue;
    dims |= (h.port == ori::kPortEast || h.port == ori::kPortWest) ? 1 : 2;
  }
  return dims;
}

// Sub-VCs per class: 2 on the torus, 1 otherwise.
int ori_model_subvcs(int cfg) {
  const ori::Model* m = model_of(cfg);
  return m == nullptr ? -1 : ori::subvcs(*m->cfg);
}

}  // extern "C"
