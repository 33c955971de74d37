/* ori_noc_topo.c: topology of the fabric from its configuration registers, and the up-down
 * table computation (model specification, "Up-down tables" and "Model internals").
 *
 * Mesh router id = base + y * mesh_x + x (base 0 for a mesh, ring_size for the hybrid);
 * North is +y, East +x. Ring router i: East to i + 1, West to i - 1, modulo the ring size.
 * Hybrid bridge: ring router 0 South and the first mesh router West face each other.
 * Torus: the mesh's ids and ports plus the wraparound links, East of column mesh_x - 1 to
 * column 0 and North of row mesh_y - 1 to row 0 (and back).
 */
#include "ori_noc_drv.h"

#include <stddef.h>

/* Distance bound of the up-down search: larger than any path over at most 32 routers. */
#define ORI_NOC_DIST_INF 0xFFu

static int is_mesh_router(const ori_noc_fabric_t *f, uint32_t router, uint32_t *x, uint32_t *y)
{
  uint32_t base;
  uint32_t idx;
  if (f->topo == ORI_NOC_TOPO_MESH || f->topo == ORI_NOC_TOPO_TORUS) {
    base = 0;
  } else if (f->topo == ORI_NOC_TOPO_HYBRID) {
    base = f->ring_size;
  } else {
    return 0;
  }
  if (f->mesh_x == 0 || router < base || router >= ori_noc_topo_num_routers(f)) return 0;
  idx = router - base;
  *x = idx % f->mesh_x;
  *y = idx / f->mesh_x;
  return 1;
}

static int is_ring_router(const ori_noc_fabric_t *f, uint32_t router)
{
  return (f->topo == ORI_NOC_TOPO_RING || f->topo == ORI_NOC_TOPO_HYBRID) &&
         router < f->ring_size;
}

uint32_t ori_noc_topo_num_routers(const ori_noc_fabric_t *fabric)
{
  switch (fabric->topo) {
    case ORI_NOC_TOPO_MESH: return fabric->mesh_x * fabric->mesh_y;
    case ORI_NOC_TOPO_TORUS: return fabric->mesh_x * fabric->mesh_y;
    case ORI_NOC_TOPO_RING: return fabric->ring_size;
    case ORI_NOC_TOPO_HYBRID: return fabric->ring_size + fabric->mesh_x * fabric->mesh_y;
    default: return 0;
  }
}

int ori_noc_topo_neighbor(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port)
{
  uint32_t x;
  uint32_t y;
  const uint32_t base = (fabric->topo == ORI_NOC_TOPO_HYBRID) ? fabric->ring_size : 0;
  const int torus = (fabric->topo == ORI_NOC_TOPO_TORUS);
  if (is_mesh_router(fabric, router, &x, &y)) {
    switch (port) {
      case ORI_NOC_PORT_NORTH:
        if (y + 1 < fabric->mesh_y) return (int)(base + (y + 1) * fabric->mesh_x + x);
        return torus ? (int)x : -1;
      case ORI_NOC_PORT_SOUTH:
        if (y > 0) return (int)(base + (y - 1) * fabric->mesh_x + x);
        return torus ? (int)((fabric->mesh_y - 1) * fabric->mesh_x + x) : -1;
      case ORI_NOC_PORT_EAST:
        if (x + 1 < fabric->mesh_x) return (int)(router + 1);
        return torus ? (int)(router - x) : -1;
      case ORI_NOC_PORT_WEST:
        if (x > 0) return (int)(router - 1);
        if (fabric->topo == ORI_NOC_TOPO_HYBRID && router == base) return 0;
        return torus ? (int)(router + fabric->mesh_x - 1) : -1;
      default: return -1;
    }
  }
  if (is_ring_router(fabric, router)) {
    switch (port) {
      case ORI_NOC_PORT_EAST:
        return (router + 1 == fabric->ring_size) ? 0 : (int)(router + 1);
      case ORI_NOC_PORT_WEST:
        return (router == 0) ? (int)(fabric->ring_size - 1) : (int)(router - 1);
      case ORI_NOC_PORT_SOUTH:
        return (fabric->topo == ORI_NOC_TOPO_HYBRID && router == 0) ? (int)base : -1;
      default: return -1;
    }
  }
  return -1;
}

int ori_noc_topo_facing_port(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port)
{
  const uint32_t base = (fabric->topo == ORI_NOC_TOPO_HYBRID) ? fabric->ring_size : 0;
  if (ori_noc_topo_neighbor(fabric, router, port) < 0) return -1;
  switch (port) {
    case ORI_NOC_PORT_NORTH: return ORI_NOC_PORT_SOUTH;
    case ORI_NOC_PORT_SOUTH:
      return (fabric->topo == ORI_NOC_TOPO_HYBRID && router == 0) ? ORI_NOC_PORT_WEST
                                                                  : ORI_NOC_PORT_NORTH;
    case ORI_NOC_PORT_EAST: return ORI_NOC_PORT_WEST;
    case ORI_NOC_PORT_WEST:
      return (fabric->topo == ORI_NOC_TOPO_HYBRID && router == base) ? ORI_NOC_PORT_SOUTH
                                                                     : ORI_NOC_PORT_EAST;
    default: return -1;
  }
}

/* Step of one dimension with k routers from coordinate a toward b: 0 done, 1 positive,
 * 2 negative; the torus's is minimal with ties to the positive direction. */
static uint32_t dim_step(int torus, uint32_t k, uint32_t a, uint32_t b)
{
  uint32_t dp;
  if (a == b) return 0;
  if (!torus) return (b > a) ? 1u : 2u;
  dp = (b >= a) ? (b - a) : (b + k - a);
  return (2u * dp <= k) ? 1u : 2u;
}

int ori_noc_topo_dor_port(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t dst)
{
  uint32_t rx;
  uint32_t ry;
  uint32_t dx;
  uint32_t dy;
  uint32_t sx;
  uint32_t sy;
  int torus;
  if (fabric == NULL) return -1;
  if (fabric->topo != ORI_NOC_TOPO_MESH && fabric->topo != ORI_NOC_TOPO_TORUS) return -1;
  if (fabric->routing != ORI_NOC_ROUTE_XY && fabric->routing != ORI_NOC_ROUTE_YX) return -1;
  if (!is_mesh_router(fabric, router, &rx, &ry)) return -1;
  if (!is_mesh_router(fabric, dst, &dx, &dy)) return -1;
  torus = (fabric->topo == ORI_NOC_TOPO_TORUS);
  sx = dim_step(torus, fabric->mesh_x, rx, dx);
  sy = dim_step(torus, fabric->mesh_y, ry, dy);
  if (fabric->routing == ORI_NOC_ROUTE_YX && sy != 0) {
    return (sy == 1) ? ORI_NOC_PORT_NORTH : ORI_NOC_PORT_SOUTH;
  }
  if (sx != 0) return (sx == 1) ? ORI_NOC_PORT_EAST : ORI_NOC_PORT_WEST;
  if (sy != 0) return (sy == 1) ? ORI_NOC_PORT_NORTH : ORI_NOC_PORT_SOUTH;
  return ORI_NOC_PORT_LOCAL;
}

/* A hop from router a to router b is up when b has the lower level, or the same level and
 * the lower router index; the reverse direction is down. */
static int hop_is_up(const uint8_t *level, uint32_t a, uint32_t b)
{
  return (level[b] < level[a]) || (level[b] == level[a] && b < a);
}

int ori_noc_updown_compute(const ori_noc_fabric_t *fabric, const uint8_t *ep_kind,
                           ori_noc_updown_t *tbl)
{
  uint32_t n;
  uint32_t queue[ORI_NOC_MAX_ROUTERS];
  uint32_t head = 0;
  uint32_t tail = 0;
  uint8_t seen[ORI_NOC_MAX_ROUTERS];
  uint8_t dist[ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_PHASES];
  uint32_t r;
  uint32_t p;
  uint32_t d;

  if (fabric == NULL || ep_kind == NULL || tbl == NULL) return ORI_NOC_EINVAL;
  if (fabric->topo == ORI_NOC_TOPO_MESH || fabric->topo == ORI_NOC_TOPO_TORUS) {
    return ORI_NOC_ENOTABLE;
  }
  if (fabric->topo != ORI_NOC_TOPO_RING && fabric->topo != ORI_NOC_TOPO_HYBRID) {
    return ORI_NOC_EINVAL;
  }
  n = ori_noc_topo_num_routers(fabric);
  if (n < 2 || n > ORI_NOC_MAX_ROUTERS || n != fabric->num_routers) return ORI_NOC_EINVAL;
  for (r = 0; r < n; r++) {
    if (ep_kind[r] > ORI_NOC_EP_SI_AXI4_LITE) return ORI_NOC_EINVAL;
  }

  tbl->num_routers = n;
  for (r = 0; r < ORI_NOC_MAX_ROUTERS; r++) {
    tbl->level[r] = 0;
    seen[r] = 0;
    for (p = 0; p < ORI_NOC_NUM_PORTS; p++) tbl->in_phase[r][p] = ORI_NOC_PHASE_UP;
    for (d = 0; d < ORI_NOC_MAX_ROUTERS; d++) {
      tbl->entry[r][d][ORI_NOC_PHASE_UP] = ORI_NOC_ROUTE_ENTRY_INVALID;
      tbl->entry[r][d][ORI_NOC_PHASE_DOWN] = ORI_NOC_ROUTE_ENTRY_INVALID;
    }
  }

  /* Breadth-first levels from the root, router 0. */
  queue[tail++] = 0;
  seen[0] = 1;
  while (head < tail) {
    const uint32_t a = queue[head++];
    for (p = 1; p < ORI_NOC_NUM_PORTS; p++) {
      const int b = ori_noc_topo_neighbor(fabric, a, p);
      if (b >= 0 && !seen[b]) {
        seen[b] = 1;
        tbl->level[b] = (uint8_t)(tbl->level[a] + 1);
        queue[tail++] = (uint32_t)b;
      }
    }
  }
  if (tail != n) return ORI_NOC_ECONFIG; /* not connected: cannot happen for these topologies */

  /* Phase label of each input port: the orientation of the link that arrives on it. */
  for (r = 0; r < n; r++) {
    for (p = 1; p < ORI_NOC_NUM_PORTS; p++) {
      const int b = ori_noc_topo_neighbor(fabric, r, p);
      if (b >= 0 && !hop_is_up(tbl->level, (uint32_t)b, r)) {
        tbl->in_phase[r][p] = ORI_NOC_PHASE_DOWN;
      }
    }
  }

  for (d = 0; d < n; d++) {
    int changed = 1;
    uint32_t round = 0;
    /* A legal path ends in the destination's Local port: no endpoint, no valid entry. */
    if (ep_kind[d] == ORI_NOC_EP_NONE) continue;

    /* dist[r][phase]: fewest hops of a legal path from r entered in that phase. Relax over
     * the states (router, phase) until nothing changes; 2 * n rounds bound the iteration. */
    for (r = 0; r < n; r++) {
      dist[r][ORI_NOC_PHASE_UP] = ORI_NOC_DIST_INF;
      dist[r][ORI_NOC_PHASE_DOWN] = ORI_NOC_DIST_INF;
    }
    dist[d][ORI_NOC_PHASE_UP] = 0;
    dist[d][ORI_NOC_PHASE_DOWN] = 0;
    while (changed && round < 2 * n + 1) {
      changed = 0;
      round++;
      for (r = 0; r < n; r++) {
        uint32_t ph;
        for (ph = 0; ph < ORI_NOC_NUM_PHASES; ph++) {
          for (p = 1; p < ORI_NOC_NUM_PORTS; p++) {
            const int b = ori_noc_topo_neighbor(fabric, r, p);
            uint32_t next_ph;
            uint32_t cand;
            if (b < 0) continue;
            if (hop_is_up(tbl->level, r, (uint32_t)b)) {
              if (ph == ORI_NOC_PHASE_DOWN) continue; /* no down-to-up turn */
              next_ph = ORI_NOC_PHASE_UP;
            } else {
              next_ph = ORI_NOC_PHASE_DOWN;
            }
            if (dist[b][next_ph] == ORI_NOC_DIST_INF) continue;
            cand = (uint32_t)dist[b][next_ph] + 1;
            if (cand < dist[r][ph]) {
              dist[r][ph] = (uint8_t)cand;
              changed = 1;
            }
          }
        }
      }
    }

    /* Entry: Local at the destination, otherwise the lowest allowed port whose hop leads to a
     * state one hop closer; invalid without a finite distance. */
    for (r = 0; r < n; r++) {
      uint32_t ph;
      for (ph = 0; ph < ORI_NOC_NUM_PHASES; ph++) {
        if (r == d) {
          tbl->entry[r][d][ph] = ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_LOCAL;
          continue;
        }
        if (dist[r][ph] == ORI_NOC_DIST_INF) continue;
        for (p = 1; p < ORI_NOC_NUM_PORTS; p++) {
          const int b = ori_noc_topo_neighbor(fabric, r, p);
          uint32_t next_ph;
          if (b < 0) continue;
          if (hop_is_up(tbl->level, r, (uint32_t)b)) {
            if (ph == ORI_NOC_PHASE_DOWN) continue;
            next_ph = ORI_NOC_PHASE_UP;
          } else {
            next_ph = ORI_NOC_PHASE_DOWN;
          }
          if (dist[b][next_ph] != ORI_NOC_DIST_INF &&
              (uint32_t)dist[b][next_ph] + 1 == dist[r][ph]) {
            tbl->entry[r][d][ph] = (uint8_t)(ORI_NOC_ROUTE_ENTRY_VALID | p);
            break;
          }
        }
      }
    }
  }
  return ORI_NOC_OK;
}
