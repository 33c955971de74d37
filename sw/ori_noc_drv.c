/* ori_noc_drv.c: identification, configuration readback, node register access, MI address
 * regions and up-down table load and verify (register specification; integration guide,
 * "Bring-up" and "Driver"; driver document, "Node register access").
 *
 * A node register is one access of the node register window: the register block holds the
 * APB transfer until the status chain answers, and serves one transfer at a time, so a node
 * write is complete when the HAL call returns and no ordering needs the driver's help. The
 * HAL reports no bus error: a failed access (PSLVERR) is seen in the sticky NODE_ERR flags.
 */
#include "ori_noc_drv.h"

#include <stddef.h>

#include "ori_regs.h"

/* Byte offsets of the global registers, from the generated register header. */
#define REG_ID ((uint32_t)offsetof(ori_regs_t, ID))
#define REG_VERSION ((uint32_t)offsetof(ori_regs_t, VERSION))
#define REG_CFG_TOPO ((uint32_t)offsetof(ori_regs_t, CFG_TOPO))
#define REG_CFG_WIDTH ((uint32_t)offsetof(ori_regs_t, CFG_WIDTH))
#define REG_CFG_EP ((uint32_t)offsetof(ori_regs_t, CFG_EP))
#define REG_NODE_ERR ((uint32_t)offsetof(ori_regs_t, NODE_ERR))
#define REG_NODE_ERR_ADDR ((uint32_t)offsetof(ori_regs_t, NODE_ERR_ADDR))

/* The window constants of ori_noc_drv.h are the generated map's (static_assert from the
 * assert.h that ori_regs.h includes; also a C++ keyword, for the Verilator build). */
static_assert(offsetof(ori_regs_t, NODE) == ORI_NOC_NODE_WINDOW_BASE,
              "node register window base");
static_assert(sizeof(((ori_regs_t *)0)->NODE) ==
                  ORI_NOC_MAX_ROUTERS * ORI_NOC_NODE_WINDOW_STRIDE,
              "node register window size");
static_assert(ORI_REGS__NODE_ERR__NODE_ERR_bm == ORI_NOC_NODE_ERR_NODE &&
                  ORI_REGS__NODE_ERR__TIMEOUT_bm == ORI_NOC_NODE_ERR_TIMEOUT &&
                  ORI_REGS__NODE_ERR__UNANSWERED_bm == ORI_NOC_NODE_ERR_UNANSWERED &&
                  ORI_REGS__NODE_ERR__STROBE_bm == ORI_NOC_NODE_ERR_STROBE,
              "NODE_ERR bits");

#define FIELD(reg, name, value) (((value) & ORI_REGS__##reg##__##name##_bm) >> \
                                 ORI_REGS__##reg##__##name##_bp)

static uint32_t rd(const ori_noc_t *noc, uint32_t offset)
{
  return ori_hal_read32(noc->hal_ctx, offset);
}

static void wr(const ori_noc_t *noc, uint32_t offset, uint32_t value)
{
  ori_hal_write32(noc->hal_ctx, offset, value);
}

static int fail(ori_noc_t *noc, int err, uint32_t node, uint32_t offset, uint32_t status,
                uint32_t rdata)
{
  noc->fail_node = node;
  noc->fail_offset = offset;
  noc->fail_status = status;
  noc->fail_addr = 0;
  noc->fail_rdata = rdata;
  return err;
}

const char *ori_noc_strerror(int err)
{
  switch (err) {
    case ORI_NOC_OK: return "ok";
    case ORI_NOC_EINVAL: return "argument out of range";
    case ORI_NOC_EID: return "identification register mismatch";
    case ORI_NOC_EVERSION: return "unsupported major version";
    case ORI_NOC_ECONFIG: return "configuration registers inconsistent";
    case ORI_NOC_EBUSY: return "status chain stays busy";
    case ORI_NOC_ETIMEOUT: return "node access got no answer within the chain time-out";
    case ORI_NOC_ECHAIN: return "node access answered with an error";
    case ORI_NOC_EOVERRUN: return "status-chain overrun during the access";
    case ORI_NOC_EVERIFY: return "read-back mismatch";
    case ORI_NOC_EPARITY: return "route-table parity error";
    case ORI_NOC_ENOTABLE: return "fabric has no up-down tables";
    case ORI_NOC_ESTATE: return "driver not initialized";
    case ORI_NOC_ENOTREADY: return "hardware did not reach the state within the poll bound";
    case ORI_NOC_ESATURATED: return "counter saturated";
    case ORI_NOC_ENOLINK: return "fabric has no link layer";
    default: return "unknown error";
  }
}

int ori_noc_init(ori_noc_t *noc, void *hal_ctx)
{
  uint32_t topo;
  uint32_t width;
  uint32_t ep;
  ori_noc_fabric_t *f;

  if (noc == NULL) return ORI_NOC_EINVAL;
  noc->hal_ctx = hal_ctx;
  noc->initialized = 0;
  noc->poll_limit = ORI_NOC_POLL_LIMIT;
  noc->fail_node = 0;
  noc->fail_offset = 0;
  noc->fail_status = 0;
  noc->fail_addr = 0;
  noc->fail_rdata = 0;
  noc->stale_node_errs = 0;

  noc->id = rd(noc, REG_ID);
  if (noc->id != ORI_NOC_ID_VALUE) return fail(noc, ORI_NOC_EID, 0, REG_ID, 0, noc->id);
  noc->version = rd(noc, REG_VERSION);
  if (FIELD(VERSION, MAJOR, noc->version) != ORI_NOC_VERSION_MAJOR) {
    return fail(noc, ORI_NOC_EVERSION, 0, REG_VERSION, 0, noc->version);
  }

  topo = rd(noc, REG_CFG_TOPO);
  width = rd(noc, REG_CFG_WIDTH);
  ep = rd(noc, REG_CFG_EP);
  f = &noc->fabric;
  f->topo = FIELD(CFG_TOPO, TOPO, topo);
  f->routing = FIELD(CFG_TOPO, ROUTING, topo);
  f->num_routers = FIELD(CFG_TOPO, ROUTERS, topo);
  f->mesh_x = FIELD(CFG_TOPO, MESH_X, topo);
  f->mesh_y = FIELD(CFG_TOPO, MESH_Y, topo);
  f->flit_data_w = FIELD(CFG_WIDTH, FLIT_DATA_W, width);
  f->axi_data_w = FIELD(CFG_WIDTH, AXI_DATA_W, width);
  f->vc_depth = FIELD(CFG_WIDTH, VC_DEPTH, width);
  f->ring_size = FIELD(CFG_WIDTH, RING_SIZE, width);
  f->num_ep = FIELD(CFG_EP, ENDPOINTS, ep);
  f->num_mi = FIELD(CFG_EP, MIS, ep);
  f->num_si = FIELD(CFG_EP, SIS, ep);
  f->link_retry = FIELD(CFG_EP, LINK_RETRY, ep);

  /* The readback must describe a fabric the router specification allows. */
  if (f->topo > ORI_NOC_TOPO_TORUS || f->routing > ORI_NOC_ROUTE_UPDOWN ||
      f->num_routers < 2 || f->num_routers > ORI_NOC_MAX_ROUTERS ||
      ori_noc_topo_num_routers(f) != f->num_routers ||
      ((f->topo == ORI_NOC_TOPO_MESH || f->topo == ORI_NOC_TOPO_TORUS) !=
       (f->routing != ORI_NOC_ROUTE_UPDOWN)) ||
      (f->topo == ORI_NOC_TOPO_TORUS && (f->mesh_x < 3 || f->mesh_y < 3)) ||
      f->num_mi + f->num_si != f->num_ep || f->num_ep > f->num_routers) {
    return fail(noc, ORI_NOC_ECONFIG, 0, REG_CFG_TOPO, 0, topo);
  }

  {
    const uint32_t stale = rd(noc, REG_NODE_ERR) & ORI_NOC_NODE_ERR_MASK;
    if (stale != 0) {
      wr(noc, REG_NODE_ERR, stale);
      noc->stale_node_errs++;
    }
  }
  noc->initialized = 1;
  return ORI_NOC_OK;
}

static int node_args(const ori_noc_t *noc, uint32_t node, uint32_t offset)
{
  if (noc == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (node >= noc->fabric.num_routers || offset > ORI_NOC_NODE_OFFSET_MAX ||
      (offset & 3u) != 0) {
    return ORI_NOC_EINVAL;
  }
  return ORI_NOC_OK;
}

int ori_noc_node_read_raw(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value)
{
  const int rc = node_args(noc, node, offset);
  if (rc != ORI_NOC_OK) return rc;
  if (value == NULL) return ORI_NOC_EINVAL;
  *value = rd(noc, ORI_NOC_NODE_ADDR(node, offset));
  return ORI_NOC_OK;
}

int ori_noc_node_write_raw(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value)
{
  const int rc = node_args(noc, node, offset);
  if (rc != ORI_NOC_OK) return rc;
  wr(noc, ORI_NOC_NODE_ADDR(node, offset), value);
  return ORI_NOC_OK;
}

int ori_noc_node_check(ori_noc_t *noc)
{
  uint32_t err;
  uint32_t addr;
  if (noc == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  err = rd(noc, REG_NODE_ERR) & ORI_NOC_NODE_ERR_MASK;
  if (err == 0) return ORI_NOC_OK;
  addr = rd(noc, REG_NODE_ERR_ADDR);
  /* Write-1-to-clear exactly the flags read. */
  wr(noc, REG_NODE_ERR, err);
  noc->fail_node = FIELD(NODE_ERR_ADDR, NODE, addr);
  noc->fail_offset = FIELD(NODE_ERR_ADDR, OFFSET, addr);
  noc->fail_status = err;
  noc->fail_addr = addr;
  noc->fail_rdata = 0;
  return (err & ORI_NOC_NODE_ERR_TIMEOUT) ? ORI_NOC_ETIMEOUT : ORI_NOC_ECHAIN;
}

int ori_noc_node_read(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value)
{
  int rc;
  if (value == NULL) return ORI_NOC_EINVAL;
  rc = ori_noc_node_read_raw(noc, node, offset, value);
  if (rc == ORI_NOC_OK) rc = ori_noc_node_check(noc);
  if (rc != ORI_NOC_OK) *value = 0;
  return rc;
}

int ori_noc_node_write(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value)
{
  const int rc = ori_noc_node_write_raw(noc, node, offset, value);
  if (rc != ORI_NOC_OK) return rc;
  return ori_noc_node_check(noc);
}

/* ------------------------------------------------------------------------------------------ */
/* MI address regions                                                                          */
/* ------------------------------------------------------------------------------------------ */

static int region_args_ok(const ori_noc_t *noc, uint32_t mi_router, uint32_t region)
{
  return noc != NULL && noc->initialized && mi_router < noc->fabric.num_routers &&
         region < ORI_NOC_NUM_REGIONS;
}

int ori_noc_get_region(ori_noc_t *noc, uint32_t mi_router, uint32_t region, uint32_t *base,
                       uint32_t *limit, uint32_t *dest, int *enable)
{
  const uint32_t off = region * ORI_NOC_MI_REGION_STRIDE;
  uint32_t v_base;
  uint32_t v_limit;
  uint32_t v_ctrl;
  int rc;

  if (noc == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (!region_args_ok(noc, mi_router, region)) return ORI_NOC_EINVAL;
  rc = ori_noc_node_read(noc, mi_router, off + ORI_NOC_MI_REG_BASE, &v_base);
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_read(noc, mi_router, off + ORI_NOC_MI_REG_LIMIT, &v_limit);
  }
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_read(noc, mi_router, off + ORI_NOC_MI_REG_CTRL, &v_ctrl);
  }
  if (rc != ORI_NOC_OK) return rc;
  if (base != NULL) *base = v_base << ORI_NOC_MI_PAGE_SHIFT;
  if (limit != NULL) *limit = (v_limit << ORI_NOC_MI_PAGE_SHIFT) | ORI_NOC_MI_PAGE_MASK;
  if (dest != NULL) *dest = v_ctrl & ORI_NOC_MI_CTRL_DEST_MASK;
  if (enable != NULL) *enable = (v_ctrl & ORI_NOC_MI_CTRL_ENABLE) != 0;
  return ORI_NOC_OK;
}

int ori_noc_set_region(ori_noc_t *noc, uint32_t mi_router, uint32_t region, uint32_t base,
                       uint32_t limit, uint32_t dest, int enable)
{
  const uint32_t off = region * ORI_NOC_MI_REGION_STRIDE;
  const uint32_t ctrl = (enable ? ORI_NOC_MI_CTRL_ENABLE : 0u) | dest;
  uint32_t r_base = 0;
  uint32_t r_limit = 0;
  uint32_t r_dest = 0;
  int r_enable = 0;
  int rc;

  if (noc == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (!region_args_ok(noc, mi_router, region) || dest >= noc->fabric.num_routers) {
    return ORI_NOC_EINVAL;
  }
  /* Regions have 4 KiB granularity: base starts a page, limit ends one. */
  if ((base & ORI_NOC_MI_PAGE_MASK) != 0u ||
      (limit & ORI_NOC_MI_PAGE_MASK) != ORI_NOC_MI_PAGE_MASK) {
    return ORI_NOC_EINVAL;
  }
  /* Disable first, so no request decodes against a half-written base and limit. */
  rc = ori_noc_node_write(noc, mi_router, off + ORI_NOC_MI_REG_CTRL, dest);
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_write(noc, mi_router, off + ORI_NOC_MI_REG_BASE,
                            base >> ORI_NOC_MI_PAGE_SHIFT);
  }
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_write(noc, mi_router, off + ORI_NOC_MI_REG_LIMIT,
                            limit >> ORI_NOC_MI_PAGE_SHIFT);
  }
  if (rc == ORI_NOC_OK) rc = ori_noc_node_write(noc, mi_router, off + ORI_NOC_MI_REG_CTRL, ctrl);
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_get_region(noc, mi_router, region, &r_base, &r_limit, &r_dest, &r_enable);
  }
  if (rc != ORI_NOC_OK) return rc;
  if (r_base != base) return fail(noc, ORI_NOC_EVERIFY, mi_router, off, 0, r_base);
  if (r_limit != limit) {
    return fail(noc, ORI_NOC_EVERIFY, mi_router, off + ORI_NOC_MI_REG_LIMIT, 0, r_limit);
  }
  if (r_dest != dest || r_enable != (enable != 0)) {
    return fail(noc, ORI_NOC_EVERIFY, mi_router, off + ORI_NOC_MI_REG_CTRL, 0,
                (r_enable ? ORI_NOC_MI_CTRL_ENABLE : 0u) | r_dest);
  }
  return ORI_NOC_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Up-down tables                                                                              */
/* ------------------------------------------------------------------------------------------ */

static uint32_t route_offset(uint32_t dst, uint32_t phase)
{
  return ORI_NOC_ROUTE_TBL_BASE + 4u * (2u * dst + phase);
}

static int route_args_ok(const ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase)
{
  return router < noc->fabric.num_routers && dst < noc->fabric.num_routers &&
         phase < ORI_NOC_NUM_PHASES;
}

int ori_noc_route_entry_write(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase,
                              uint32_t entry, int inject_parity)
{
  uint32_t value;
  if (noc == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (noc->fabric.routing != ORI_NOC_ROUTE_UPDOWN) return ORI_NOC_ENOTABLE;
  if (!route_args_ok(noc, router, dst, phase) || (entry & ~ORI_NOC_ROUTE_ENTRY_MASK) != 0) {
    return ORI_NOC_EINVAL;
  }
  value = entry | (inject_parity ? ORI_NOC_ROUTE_WR_INJECT_PARITY : 0u);
  return ori_noc_node_write(noc, router, route_offset(dst, phase), value);
}

int ori_noc_route_entry_read(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase,
                             uint32_t *raw)
{
  if (noc == NULL || raw == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (noc->fabric.routing != ORI_NOC_ROUTE_UPDOWN) return ORI_NOC_ENOTABLE;
  if (!route_args_ok(noc, router, dst, phase)) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, route_offset(dst, phase), raw);
}

static int table_ok(const ori_noc_t *noc, const ori_noc_updown_t *tbl)
{
  uint32_t r;
  uint32_t d;
  uint32_t ph;
  if (tbl->num_routers != noc->fabric.num_routers) return 0;
  for (r = 0; r < tbl->num_routers; r++) {
    for (d = 0; d < tbl->num_routers; d++) {
      for (ph = 0; ph < ORI_NOC_NUM_PHASES; ph++) {
        if ((tbl->entry[r][d][ph] & ~ORI_NOC_ROUTE_ENTRY_MASK) != 0) return 0;
      }
    }
  }
  return 1;
}

int ori_noc_updown_load(ori_noc_t *noc, const ori_noc_updown_t *tbl)
{
  uint32_t r;
  uint32_t d;
  uint32_t ph;
  if (noc == NULL || tbl == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (noc->fabric.routing != ORI_NOC_ROUTE_UPDOWN) return ORI_NOC_ENOTABLE;
  if (!table_ok(noc, tbl)) return ORI_NOC_EINVAL;
  /* Raw writes, one NODE_ERR check per router: one window transfer per entry. */
  for (r = 0; r < tbl->num_routers; r++) {
    int rc = ORI_NOC_OK;
    for (d = 0; rc == ORI_NOC_OK && d < tbl->num_routers; d++) {
      for (ph = 0; rc == ORI_NOC_OK && ph < ORI_NOC_NUM_PHASES; ph++) {
        rc = ori_noc_node_write_raw(noc, r, route_offset(d, ph), tbl->entry[r][d][ph]);
      }
    }
    if (rc == ORI_NOC_OK) rc = ori_noc_node_check(noc);
    if (rc != ORI_NOC_OK) return rc;
  }
  return ORI_NOC_OK;
}

int ori_noc_updown_verify(ori_noc_t *noc, const ori_noc_updown_t *tbl)
{
  uint32_t r;
  uint32_t d;
  uint32_t ph;
  if (noc == NULL || tbl == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  if (noc->fabric.routing != ORI_NOC_ROUTE_UPDOWN) return ORI_NOC_ENOTABLE;
  if (!table_ok(noc, tbl)) return ORI_NOC_EINVAL;
  /* Raw reads of a router's entries, one NODE_ERR check, then the compares. */
  for (r = 0; r < tbl->num_routers; r++) {
    uint32_t raws[ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_PHASES];
    int rc = ORI_NOC_OK;
    for (d = 0; rc == ORI_NOC_OK && d < tbl->num_routers; d++) {
      for (ph = 0; rc == ORI_NOC_OK && ph < ORI_NOC_NUM_PHASES; ph++) {
        rc = ori_noc_node_read_raw(noc, r, route_offset(d, ph), &raws[d][ph]);
      }
    }
    if (rc == ORI_NOC_OK) rc = ori_noc_node_check(noc);
    if (rc != ORI_NOC_OK) return rc;
    for (d = 0; d < tbl->num_routers; d++) {
      for (ph = 0; ph < ORI_NOC_NUM_PHASES; ph++) {
        const uint32_t raw = raws[d][ph];
        if ((raw & ORI_NOC_ROUTE_RD_PARITY_ERR) != 0) {
          return fail(noc, ORI_NOC_EPARITY, r, route_offset(d, ph), 0, raw);
        }
        if ((raw & ORI_NOC_ROUTE_ENTRY_MASK) != tbl->entry[r][d][ph]) {
          return fail(noc, ORI_NOC_EVERIFY, r, route_offset(d, ph), 0, raw);
        }
      }
    }
  }
  return ORI_NOC_OK;
}

int ori_noc_check_endpoints(const ori_noc_t *noc, const uint8_t *ep_kind)
{
  uint32_t r;
  uint32_t mi = 0;
  uint32_t si = 0;
  if (noc == NULL || ep_kind == NULL) return ORI_NOC_EINVAL;
  if (!noc->initialized) return ORI_NOC_ESTATE;
  for (r = 0; r < noc->fabric.num_routers; r++) {
    switch (ep_kind[r]) {
      case ORI_NOC_EP_NONE: break;
      case ORI_NOC_EP_MI_AXI4:
      case ORI_NOC_EP_MI_AXI4_LITE: mi++; break;
      case ORI_NOC_EP_SI_AXI4:
      case ORI_NOC_EP_SI_AXI4_LITE: si++; break;
      default: return ORI_NOC_EINVAL;
    }
  }
  return (mi == noc->fabric.num_mi && si == noc->fabric.num_si) ? ORI_NOC_OK : ORI_NOC_ECONFIG;
}

int ori_noc_bringup(ori_noc_t *noc, void *hal_ctx, const uint8_t *ep_kind,
                    ori_noc_updown_t *tbl)
{
  int rc = ori_noc_init(noc, hal_ctx);
  if (rc != ORI_NOC_OK) return rc;
  if (ep_kind != NULL) {
    rc = ori_noc_check_endpoints(noc, ep_kind);
    if (rc != ORI_NOC_OK) return rc;
  }
  if (noc->fabric.routing != ORI_NOC_ROUTE_UPDOWN) return ORI_NOC_OK;
  if (ep_kind == NULL || tbl == NULL) return ORI_NOC_EINVAL;
  rc = ori_noc_updown_compute(&noc->fabric, ep_kind, tbl);
  if (rc == ORI_NOC_OK) rc = ori_noc_updown_load(noc, tbl);
  if (rc == ORI_NOC_OK) rc = ori_noc_updown_verify(noc, tbl);
  return rc;
}
