/* ori_noc_drv_model_check.c: the driver's up-down tables against the C++ reference model.
 *
 * Links with the reference model's DPI-C functions (dv/model/ori_model.cpp and
 * ori_model_dpi.cpp, plain extern "C" functions of int arguments) and compares, for every
 * configuration of the model specification's index, every table entry and every input-port
 * phase label that ori_noc_updown_compute gives with the model's. The endpoint sets are the
 * model specification's ("Model internals", "Configurations"). Prints "N passed, N failed".
 */
#include <stdio.h>
#include <string.h>

#include "ori_noc_drv.h"

/* Reference model, doc: model specification, "DPI functions". */
extern int ori_model_num_routers(int cfg);
extern int ori_model_table_entry(int cfg, int router, int dst, int phase);
extern int ori_model_in_phase(int cfg, int router, int port);

static unsigned g_pass;
static unsigned g_fail;

static void check(int cond, const char *what, int cfg, int a, int b, int c)
{
  if (cond) {
    g_pass++;
  } else {
    g_fail++;
    printf("FAIL: configuration %d: %s (%d, %d, %d)\n", cfg, what, a, b, c);
  }
}

/* Fabric description and endpoint set of a configuration index, as the configuration
 * registers of that fabric would report them. */
static void describe(int cfg, ori_noc_fabric_t *fab, uint8_t *ep)
{
  uint32_t r;
  memset(fab, 0, sizeof(*fab));
  memset(ep, ORI_NOC_EP_NONE, ORI_NOC_MAX_ROUTERS);
  switch (cfg) {
    case 0:
    case 1:
      fab->topo = ORI_NOC_TOPO_MESH;
      fab->routing = (cfg == 0) ? ORI_NOC_ROUTE_XY : ORI_NOC_ROUTE_YX;
      fab->mesh_x = 4;
      fab->mesh_y = 4;
      fab->num_routers = 16;
      for (r = 0; r < 16; r++) ep[r] = (r < 8) ? ORI_NOC_EP_MI_AXI4 : ORI_NOC_EP_SI_AXI4;
      break;
    case 2:
      fab->topo = ORI_NOC_TOPO_HYBRID;
      fab->routing = ORI_NOC_ROUTE_UPDOWN;
      fab->mesh_x = 2;
      fab->mesh_y = 2;
      fab->ring_size = 4;
      fab->num_routers = 8;
      ep[1] = ORI_NOC_EP_MI_AXI4;
      ep[2] = ORI_NOC_EP_MI_AXI4;
      ep[3] = ORI_NOC_EP_SI_AXI4_LITE;
      ep[5] = ORI_NOC_EP_MI_AXI4_LITE;
      ep[6] = ORI_NOC_EP_SI_AXI4;
      ep[7] = ORI_NOC_EP_SI_AXI4;
      break;
    default:
      fab->topo = ORI_NOC_TOPO_RING;
      fab->routing = ORI_NOC_ROUTE_UPDOWN;
      fab->ring_size = 6;
      fab->num_routers = 6;
      for (r = 0; r < 6; r++) ep[r] = (r < 3) ? ORI_NOC_EP_MI_AXI4 : ORI_NOC_EP_SI_AXI4;
      break;
  }
}

int main(void)
{
  static ori_noc_updown_t tbl;
  int cfg;
  for (cfg = 0; cfg < 4; cfg++) {
    ori_noc_fabric_t fab;
    uint8_t ep[ORI_NOC_MAX_ROUTERS];
    int rc;
    int r;
    int d;
    int ph;
    int p;
    const int n = ori_model_num_routers(cfg);
    describe(cfg, &fab, ep);
    check(n == (int)fab.num_routers, "router count", cfg, n, (int)fab.num_routers, 0);
    rc = ori_noc_updown_compute(&fab, ep, &tbl);
    if (fab.topo == ORI_NOC_TOPO_MESH) {
      check(rc == ORI_NOC_ENOTABLE, "mesh has no tables", cfg, rc, 0, 0);
      check(ori_model_table_entry(cfg, 0, 1, 0) == -1, "model has no mesh tables", cfg, 0, 1, 0);
      continue;
    }
    check(rc == ORI_NOC_OK, "compute", cfg, rc, 0, 0);
    if (rc != ORI_NOC_OK) continue;
    for (r = 0; r < n; r++) {
      for (d = 0; d < n; d++) {
        for (ph = 0; ph < 2; ph++) {
          const int want = ori_model_table_entry(cfg, r, d, ph);
          check(tbl.entry[r][d][ph] == want, "table entry (router, dst, phase)", cfg, r, d, ph);
        }
      }
      for (p = 0; p < (int)ORI_NOC_NUM_PORTS; p++) {
        const int want = ori_model_in_phase(cfg, r, p);
        check(tbl.in_phase[r][p] == want, "phase label (router, port)", cfg, r, p, 0);
      }
    }
  }
  printf("%u passed, %u failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
