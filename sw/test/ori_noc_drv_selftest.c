/* ori_noc_drv_selftest.c: host self test of the driver against a fake register file.
 *
 * The fake (ori_fake_regs.c) is a C model of the global registers and of a status chain
 * whose stops keep the node registers, written from the specifications; this test uses its MI
 * address regions and up-down route tables. It counts every use of the chain window that the
 * protocol forbids. The expected tables are the ones printed in the model specification,
 * "Model internals", copied here as text.
 *
 * Prints one line per failed check and "N passed, N failed" at the end; exit status 1 when
 * any check failed.
 */
#include <stddef.h>
#include <stdio.h>
#include <string.h>

#include "ori_fake_regs.h"
#include "ori_noc_drv.h"

/* ------------------------------------------------------------------------------------------ */
/* Checks                                                                                      */
/* ------------------------------------------------------------------------------------------ */
static unsigned g_pass;
static unsigned g_fail;

static void check(int cond, const char *what, long got, long want)
{
  if (cond) {
    g_pass++;
  } else {
    g_fail++;
    printf("FAIL: %s (got %ld, expected %ld)\n", what, got, want);
  }
}

/* Each argument is evaluated once: got is often the call under test. */
static void check_eq(long got, long want, const char *what) { check(got == want, what, got, want); }
#define CHECK_EQ(got, want, what) check_eq((long)(got), (long)(want), (what))

/* ------------------------------------------------------------------------------------------ */
/* Expected tables, as printed in the model specification, "Model internals"                   */
/* ------------------------------------------------------------------------------------------ */
static const char *const kHubTable[8] = {
    "-/- E/E E/E W/W -/- S/S S/S S/S", "-/- L/L E/E W/- -/- W/- W/- W/-",
    "-/- W/- L/L E/- -/- E/- E/- E/-", "-/- E/- W/W L/L -/- E/- E/- E/-",
    "-/- W/- W/- W/- -/- E/E N/N N/N", "-/- W/- W/- W/- -/- L/L W/- N/N",
    "-/- S/- S/- S/- -/- S/- L/L E/E", "-/- S/- S/- S/- -/- S/- W/- L/L",
};
static const uint8_t kHubLevels[8] = {0, 1, 2, 1, 1, 2, 2, 3};
/* Phase labels, ports L N E S W: u up, d down, - absent (up). */
static const char *const kHubLabels[8] = {
    "--uuu", "u-u-d", "u-d-d", "u-d-u", "-uu-d", "uu--d", "u-ud-", "u--dd",
};

static const char *const kRing6Table[6] = {
    "L/L E/E E/E E/E W/W W/W", "W/- L/L E/E E/E W/- W/-", "W/- W/- L/L E/E W/- W/-",
    "E/- W/- W/- L/L E/- E/-", "E/- E/- E/- W/W L/L E/-", "E/- E/- E/- W/W W/W L/L",
};
static const uint8_t kRing6Levels[6] = {0, 1, 2, 3, 2, 1};

static uint8_t entry_of(char c)
{
  switch (c) {
    case 'L': return ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_LOCAL;
    case 'N': return ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_NORTH;
    case 'E': return ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_EAST;
    case 'S': return ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_SOUTH;
    case 'W': return ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_WEST;
    default: return ORI_NOC_ROUTE_ENTRY_INVALID;
  }
}

/* Compare computed tables with rows of "up/down" cells; returns the number of differences. */
static unsigned compare_table(const ori_noc_updown_t *t, const char *const *rows, uint32_t n)
{
  unsigned diff = 0;
  uint32_t r;
  uint32_t d;
  for (r = 0; r < n; r++) {
    for (d = 0; d < n; d++) {
      const char *cell = rows[r] + 4 * d;
      if (t->entry[r][d][ORI_NOC_PHASE_UP] != entry_of(cell[0]) ||
          t->entry[r][d][ORI_NOC_PHASE_DOWN] != entry_of(cell[2])) {
        printf("  table differs at router %u dst %u: got %x/%x, document %c/%c\n", r, d,
               t->entry[r][d][0], t->entry[r][d][1], cell[0], cell[2]);
        diff++;
      }
    }
  }
  return diff;
}

/* ------------------------------------------------------------------------------------------ */
/* Tests                                                                                       */
/* ------------------------------------------------------------------------------------------ */
static fake_t g_fake;
static ori_noc_t g_noc;
static ori_noc_updown_t g_tbl;

static void test_init(void)
{
  fake_t *f = &g_fake;
  ori_noc_t *n = &g_noc;
  uint32_t v = 0;

  fake_init(f, 1);
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_OK, "init hub");
  CHECK_EQ(n->fabric.topo, ORI_NOC_TOPO_HYBRID, "hub topology");
  CHECK_EQ(n->fabric.routing, ORI_NOC_ROUTE_UPDOWN, "hub routing");
  CHECK_EQ(n->fabric.num_routers, 8, "hub routers");
  CHECK_EQ(n->fabric.mesh_x, 2, "hub mesh x");
  CHECK_EQ(n->fabric.mesh_y, 2, "hub mesh y");
  CHECK_EQ(n->fabric.ring_size, 4, "hub ring size");
  CHECK_EQ(n->fabric.flit_data_w, 32, "hub flit width");
  CHECK_EQ(n->fabric.axi_data_w, 32, "hub AXI data width");
  CHECK_EQ(n->fabric.vc_depth, 4, "hub VC depth");
  CHECK_EQ(n->fabric.num_ep, 6, "hub endpoints");
  CHECK_EQ(n->fabric.num_mi, 3, "hub MIs");
  CHECK_EQ(n->fabric.num_si, 3, "hub SIs");
  CHECK_EQ(f->bad_register, 0, "init touches mapped registers only");

  fake_init(f, 0);
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_OK, "init edge");
  CHECK_EQ(n->fabric.topo, ORI_NOC_TOPO_MESH, "edge topology");
  CHECK_EQ(n->fabric.num_routers, 16, "edge routers");
  CHECK_EQ(n->fabric.num_mi, 8, "edge MIs");

  fake_init(f, 1);
  f->id = 0x12345678u;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_EID, "wrong ID");
  CHECK_EQ(ori_noc_node_read(n, 1, 0, &v), ORI_NOC_ESTATE, "access after failed init");
  fake_init(f, 1);
  f->version = 0x00010000u;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_EVERSION, "major version 1 (the indirect window)");
  fake_init(f, 1);
  f->version = 0x00030000u;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_EVERSION, "major version 3");
  fake_init(f, 1);
  f->version = 0x00020007u;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_OK, "minor version 7 accepted");
  fake_init(f, 1);
  f->cfg_topo = (f->cfg_topo & ~0xFF00u) | (9u << 8);
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_ECONFIG, "router count disagrees with topology");
  fake_init(f, 0);
  f->cfg_topo |= 2u << 2;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_ECONFIG, "mesh with up-down routing");
  fake_init(f, 1);
  f->cfg_ep = 6u | (3u << 8) | (2u << 16);
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_ECONFIG, "endpoint counts disagree");
  fake_init(f, 1);
  f->node_err = 0x5u;
  CHECK_EQ(ori_noc_init(n, f), ORI_NOC_OK, "init with a stale NODE_ERR");
  CHECK_EQ(f->node_err, 0, "stale NODE_ERR cleared by init");
  CHECK_EQ(n->stale_node_errs, 1, "stale NODE_ERR counted");

  memset(n, 0, sizeof(*n));
  CHECK_EQ(ori_noc_node_read(n, 1, 0, &v), ORI_NOC_ESTATE, "access before init");
  CHECK_EQ(ori_noc_init(NULL, f), ORI_NOC_EINVAL, "null context");
}

static void test_chain(void)
{
  fake_t *f = &g_fake;
  ori_noc_t *n = &g_noc;
  uint32_t v = 0;
  unsigned reads;
  unsigned writes;
  unsigned checks;

  fake_init(f, 1);
  ori_noc_init(n, f);
  /* One window access and one NODE_ERR read per access (driver document, "Node register
   * access"). */
  reads = f->window_reads;
  checks = f->node_err_reads;
  CHECK_EQ(ori_noc_node_write(n, 2, 0x24, 0x000CAFEu), ORI_NOC_OK, "window write");
  CHECK_EQ(f->region[2][2][1], 0x000CAFEu, "window write reached the node");
  CHECK_EQ(f->window_writes, 1, "one window transfer per write");
  CHECK_EQ(ori_noc_node_read(n, 2, 0x24, &v), ORI_NOC_OK, "window read");
  CHECK_EQ(v, 0x000CAFEu, "window read data");
  CHECK_EQ(f->window_reads - reads, 1, "one window transfer per read");
  CHECK_EQ(f->node_err_reads - checks, 2, "one NODE_ERR check per access");

  CHECK_EQ(ori_noc_node_read(n, 3, 0x00, &v), ORI_NOC_ECHAIN, "SI answers err");
  CHECK_EQ(v, 0, "a failed read gives 0");
  CHECK_EQ(n->fail_node, 3, "failing node recorded");
  CHECK_EQ(n->fail_status, 1u, "NODE_ERR.node_err recorded");
  CHECK_EQ(n->fail_addr, 3u << 16, "NODE_ERR_ADDR recorded");
  CHECK_EQ(f->node_err, 0, "NODE_ERR cleared after the failure");
  CHECK_EQ(ori_noc_node_read(n, 1, 0xC00, &v), ORI_NOC_ECHAIN, "offset 0xC00 answers err");
  CHECK_EQ(ori_noc_node_read(n, 1, 0x1000, &v), ORI_NOC_EINVAL, "offset beyond 12 bits");
  CHECK_EQ(ori_noc_node_read(n, 1, 0x2, &v), ORI_NOC_EINVAL, "misaligned offset");
  CHECK_EQ(ori_noc_node_read(n, 8, 0x0, &v), ORI_NOC_EINVAL, "node beyond router count");
  CHECK_EQ(ori_noc_node_read(n, 1, 0x0, NULL), ORI_NOC_EINVAL, "null read pointer");
  CHECK_EQ(ori_noc_node_write(n, 1, 0x8, 31u), ORI_NOC_ECHAIN, "dest beyond routers: err");
  CHECK_EQ(n->fail_addr, 0x80000000u | (1u << 16) | 0x8u, "failed write address recorded");

  /* A node that never answers: the chain's time-out, NODE_ERR.timeout. */
  f->hang = 1;
  writes = f->window_writes;
  CHECK_EQ(ori_noc_node_read(n, 1, 0x0, &v), ORI_NOC_ETIMEOUT, "access ends by the time-out");
  CHECK_EQ(n->fail_status, 2u, "NODE_ERR.timeout recorded");
  CHECK_EQ(ori_noc_node_write(n, 1, 0x0, 1u), ORI_NOC_ETIMEOUT, "write ends by the time-out");
  CHECK_EQ(f->window_writes - writes, 1, "no retry of a timed-out write");
  f->hang = 0;
  CHECK_EQ(ori_noc_node_read(n, 1, 0x0, &v), ORI_NOC_OK, "access after the hang resolves");

  /* Raw accesses and one check: a failure anywhere fails the check. */
  checks = f->node_err_reads;
  CHECK_EQ(ori_noc_node_read_raw(n, 2, 0x24, &v), ORI_NOC_OK, "raw read");
  CHECK_EQ(v, 0x000CAFEu, "raw read data");
  CHECK_EQ(ori_noc_node_write_raw(n, 3, 0x08, 7u), ORI_NOC_OK, "raw write to an SI");
  CHECK_EQ(ori_noc_node_read_raw(n, 2, 0x24, &v), ORI_NOC_OK, "raw read after the failure");
  CHECK_EQ(f->node_err_reads - checks, 0, "raw accesses read no NODE_ERR");
  CHECK_EQ(ori_noc_node_check(n), ORI_NOC_ECHAIN, "the check finds the failure");
  CHECK_EQ(n->fail_addr, 0x80000000u | (3u << 16) | 0x8u, "the first failure's address");
  CHECK_EQ(ori_noc_node_check(n), ORI_NOC_OK, "NODE_ERR cleared by the check");

  CHECK_EQ(f->bad_register, 0, "node accesses use mapped registers only");
  CHECK_EQ(f->violations, 0, "no access the driver must not make");
}

static void test_regions(void)
{
  fake_t *f = &g_fake;
  ori_noc_t *n = &g_noc;
  uint32_t base = 0;
  uint32_t limit = 0;
  uint32_t dest = 0;
  int enable = 0;

  fake_init(f, 1);
  ori_noc_init(n, f);
  f->region[5][4][2] = ORI_NOC_MI_CTRL_ENABLE | 6u; /* enabled before reprogramming */
  CHECK_EQ(ori_noc_set_region(n, 5, 4, 0x40000000u, 0x4FFFFFFFu, 7, 1), ORI_NOC_OK,
           "set region");
  CHECK_EQ(f->first_ctrl_write_enable, 0, "region disabled before base and limit change");
  CHECK_EQ(f->region[5][4][0], 0x40000u, "region base stored as its page");
  CHECK_EQ(f->region[5][4][1], 0x4FFFFu, "region limit stored as its page");
  CHECK_EQ(f->region[5][4][2], ORI_NOC_MI_CTRL_ENABLE | 7u, "region {enable, dest} stored");
  CHECK_EQ(ori_noc_get_region(n, 5, 4, &base, &limit, &dest, &enable), ORI_NOC_OK,
           "get region");
  CHECK_EQ(base, 0x40000000u, "read-back base");
  CHECK_EQ(limit, 0x4FFFFFFFu, "read-back limit");
  CHECK_EQ(dest, 7, "read-back dest");
  CHECK_EQ(enable, 1, "read-back enable");
  CHECK_EQ(ori_noc_get_region(n, 5, 4, NULL, NULL, &dest, NULL), ORI_NOC_OK,
           "get region, null outputs");
  CHECK_EQ(ori_noc_set_region(n, 1, 15, 0, 0xFFFFFFFFu, 3, 0), ORI_NOC_OK,
           "set region 15 disabled");
  CHECK_EQ(f->region[1][15][2], 3u, "disabled region keeps dest");

  CHECK_EQ(ori_noc_set_region(n, 5, 16, 0, 1, 3, 1), ORI_NOC_EINVAL, "region 16");
  CHECK_EQ(ori_noc_set_region(n, 5, 0, 0, 1, 8, 1), ORI_NOC_EINVAL, "dest beyond routers");
  CHECK_EQ(ori_noc_set_region(n, 8, 0, 0, 1, 3, 1), ORI_NOC_EINVAL, "router beyond count");
  CHECK_EQ(ori_noc_set_region(n, 6, 0, 0, 0xFFFu, 3, 1), ORI_NOC_ECHAIN, "region of an SI");
  f->limit_stuck_low = 0x1u;
  CHECK_EQ(ori_noc_set_region(n, 2, 0, 0x0u, 0x0FFFFFFFu, 6, 1), ORI_NOC_EVERIFY,
           "limit bit stuck: read-back mismatch");
  CHECK_EQ(n->fail_offset, 0x4u, "mismatching register recorded");
  CHECK_EQ(n->fail_rdata, 0x0FFFEFFFu, "mismatching value recorded (as bytes)");
  CHECK_EQ(f->violations, 0, "regions: no access the driver must not make");
  CHECK_EQ(f->bad_register, 0, "regions: mapped registers only");
}

static void test_compute(void)
{
  ori_noc_fabric_t fab;
  uint8_t ep[ORI_NOC_MAX_ROUTERS];
  uint32_t r;
  uint32_t p;
  unsigned diff;

  /* Sensor hub. */
  memset(&fab, 0, sizeof(fab));
  fab.topo = ORI_NOC_TOPO_HYBRID;
  fab.routing = ORI_NOC_ROUTE_UPDOWN;
  fab.num_routers = 8;
  fab.mesh_x = 2;
  fab.mesh_y = 2;
  fab.ring_size = 4;
  memset(ep, 0, sizeof(ep));
  ep[1] = ORI_NOC_EP_MI_AXI4;
  ep[2] = ORI_NOC_EP_MI_AXI4;
  ep[3] = ORI_NOC_EP_SI_AXI4_LITE;
  ep[5] = ORI_NOC_EP_MI_AXI4_LITE;
  ep[6] = ORI_NOC_EP_SI_AXI4;
  ep[7] = ORI_NOC_EP_SI_AXI4;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_OK, "compute hub");
  CHECK_EQ(g_tbl.num_routers, 8, "hub table size");
  diff = compare_table(&g_tbl, kHubTable, 8);
  CHECK_EQ(diff, 0, "hub tables equal the model specification's table (128 entries)");
  for (r = 0; r < 8; r++) CHECK_EQ(g_tbl.level[r], kHubLevels[r], "hub level");
  for (r = 0; r < 8; r++) {
    for (p = 0; p < ORI_NOC_NUM_PORTS; p++) {
      const uint8_t want = (kHubLabels[r][p] == 'd') ? ORI_NOC_PHASE_DOWN : ORI_NOC_PHASE_UP;
      CHECK_EQ(g_tbl.in_phase[r][p], want, "hub phase label");
    }
  }
  /* Topology facts used by the tables. */
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 0, ORI_NOC_PORT_SOUTH), 4, "bridge 0.South to 4");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 4, ORI_NOC_PORT_WEST), 0, "bridge 4.West to 0");
  CHECK_EQ(ori_noc_topo_facing_port(&fab, 0, ORI_NOC_PORT_SOUTH), ORI_NOC_PORT_WEST,
           "bridge facing port at 0");
  CHECK_EQ(ori_noc_topo_facing_port(&fab, 4, ORI_NOC_PORT_WEST), ORI_NOC_PORT_SOUTH,
           "bridge facing port at 4");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 6, ORI_NOC_PORT_WEST), -1, "router 6 has no West");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 3, ORI_NOC_PORT_EAST), 0, "ring wraps 3 to 0");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 5, ORI_NOC_PORT_NORTH), 7, "mesh 5 North to 7");

  /* Test ring of six routers, an endpoint at every router. */
  memset(&fab, 0, sizeof(fab));
  fab.topo = ORI_NOC_TOPO_RING;
  fab.routing = ORI_NOC_ROUTE_UPDOWN;
  fab.num_routers = 6;
  fab.ring_size = 6;
  memset(ep, ORI_NOC_EP_SI_AXI4, sizeof(ep));
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_OK, "compute ring6");
  diff = compare_table(&g_tbl, kRing6Table, 6);
  CHECK_EQ(diff, 0, "ring6 tables equal the model specification's table (72 entries)");
  for (r = 0; r < 6; r++) CHECK_EQ(g_tbl.level[r], kRing6Levels[r], "ring6 level");
  for (r = 0; r < 6; r++) {
    const int east_down = (r == 3 || r == 4 || r == 5);
    const int west_down = (r == 1 || r == 2 || r == 3);
    CHECK_EQ(g_tbl.in_phase[r][ORI_NOC_PORT_LOCAL], ORI_NOC_PHASE_UP, "ring6 Local up");
    CHECK_EQ(g_tbl.in_phase[r][ORI_NOC_PORT_EAST], east_down, "ring6 East label");
    CHECK_EQ(g_tbl.in_phase[r][ORI_NOC_PORT_WEST], west_down, "ring6 West label");
  }

  /* Ring of five (levels 0, 1, 2, 2, 1): the link 2-3 joins equal levels, so it is up from
   * 3 to 2 (lower index) and down from 2 to 3. Worked out by hand from the rule. */
  fab.num_routers = 5;
  fab.ring_size = 5;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_OK, "compute ring5");
  CHECK_EQ(g_tbl.level[3], 2, "ring5 level of router 3");
  CHECK_EQ(g_tbl.entry[3][2][ORI_NOC_PHASE_UP], ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_WEST,
           "ring5 3 to 2, up: West, an up hop between equal levels");
  CHECK_EQ(g_tbl.entry[3][2][ORI_NOC_PHASE_DOWN], ORI_NOC_ROUTE_ENTRY_INVALID,
           "ring5 3 to 2, down: invalid");
  CHECK_EQ(g_tbl.entry[2][3][ORI_NOC_PHASE_DOWN], ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_EAST,
           "ring5 2 to 3, down: East, a down hop between equal levels");
  CHECK_EQ(g_tbl.entry[4][2][ORI_NOC_PHASE_UP], ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_EAST,
           "ring5 4 to 2, up: East over the root, the two-hop path takes a down-up turn");
  CHECK_EQ(g_tbl.entry[4][2][ORI_NOC_PHASE_DOWN], ORI_NOC_ROUTE_ENTRY_INVALID,
           "ring5 4 to 2, down: invalid");
  CHECK_EQ(g_tbl.in_phase[2][ORI_NOC_PORT_EAST], ORI_NOC_PHASE_UP, "ring5 2.East label up");
  CHECK_EQ(g_tbl.in_phase[3][ORI_NOC_PORT_WEST], ORI_NOC_PHASE_DOWN, "ring5 3.West label down");

  /* Mesh: no tables; bad arguments. */
  fab.topo = ORI_NOC_TOPO_MESH;
  fab.routing = ORI_NOC_ROUTE_XY;
  fab.mesh_x = 4;
  fab.mesh_y = 4;
  fab.num_routers = 16;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_ENOTABLE, "compute on a mesh");
  fab.topo = ORI_NOC_TOPO_RING;
  fab.routing = ORI_NOC_ROUTE_UPDOWN;
  fab.ring_size = 6;
  fab.num_routers = 5;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_EINVAL, "router count mismatch");
  fab.num_routers = 6;
  ep[2] = 7;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_EINVAL, "unknown endpoint kind");
  CHECK_EQ(ori_noc_updown_compute(&fab, NULL, &g_tbl), ORI_NOC_EINVAL, "null endpoint table");
}

static void test_load_verify(void)
{
  fake_t *f = &g_fake;
  ori_noc_t *n = &g_noc;
  uint32_t r;
  uint32_t d;
  uint32_t ph;
  unsigned diff = 0;
  uint32_t raw = 0;

  fake_init(f, 1);
  CHECK_EQ(ori_noc_bringup(n, f, f->ep, &g_tbl), ORI_NOC_OK, "bring-up of the hub");
  CHECK_EQ(f->window_writes, 128, "every entry of every router written once");
  CHECK_EQ(f->window_reads, 128, "every entry read back once");
  for (r = 0; r < 8; r++) {
    for (d = 0; d < 8; d++) {
      for (ph = 0; ph < 2; ph++) {
        if (f->tbl_entry[r][d][ph] != g_tbl.entry[r][d][ph]) diff++;
        if (f->tbl_par[r][d][ph] != fake_parity4(g_tbl.entry[r][d][ph])) diff++;
      }
    }
  }
  CHECK_EQ(diff, 0, "node tables equal the computed tables, with good parity");
  CHECK_EQ(compare_table(&g_tbl, kHubTable, 8), 0, "loaded tables are the document's");
  CHECK_EQ(f->violations, 0, "load and verify: no access the driver must not make");
  CHECK_EQ(f->bad_register, 0, "load and verify: mapped registers only");

  /* Parity error injection on one entry is found by verify. */
  CHECK_EQ(ori_noc_route_entry_write(n, 6, 7, ORI_NOC_PHASE_DOWN, g_tbl.entry[6][7][1], 1),
           ORI_NOC_OK, "inject route-table parity error");
  CHECK_EQ(ori_noc_route_entry_read(n, 6, 7, ORI_NOC_PHASE_DOWN, &raw), ORI_NOC_OK,
           "read injected entry");
  CHECK_EQ((raw & ORI_NOC_ROUTE_RD_PARITY_ERR) != 0, 1, "parity-error bit reads set");
  CHECK_EQ(ori_noc_updown_verify(n, &g_tbl), ORI_NOC_EPARITY, "verify finds the parity error");
  CHECK_EQ(n->fail_node, 6, "parity error router");
  CHECK_EQ(n->fail_offset, 0x400u + 4u * (2u * 7u + 1u), "parity error offset");
  CHECK_EQ(ori_noc_updown_load(n, &g_tbl), ORI_NOC_OK, "reload");
  CHECK_EQ(ori_noc_updown_verify(n, &g_tbl), ORI_NOC_OK, "verify after reload");

  /* A changed entry is found by verify. */
  f->tbl_entry[2][5][0] = ORI_NOC_ROUTE_ENTRY_VALID | ORI_NOC_PORT_WEST;
  f->tbl_par[2][5][0] = (uint8_t)fake_parity4(f->tbl_entry[2][5][0]);
  CHECK_EQ(ori_noc_updown_verify(n, &g_tbl), ORI_NOC_EVERIFY, "verify finds a changed entry");
  CHECK_EQ(n->fail_node, 2, "changed entry router");
  CHECK_EQ(n->fail_offset, 0x400u + 4u * (2u * 5u), "changed entry offset");

  /* Endpoint table that disagrees with CFG_EP. */
  fake_init(f, 1);
  {
    uint8_t ep[ORI_NOC_MAX_ROUTERS];
    memcpy(ep, f->ep, sizeof(ep));
    ep[0] = ORI_NOC_EP_MI_AXI4;
    CHECK_EQ(ori_noc_bringup(n, f, ep, &g_tbl), ORI_NOC_ECONFIG,
             "endpoint table disagrees with CFG_EP");
    CHECK_EQ(f->window_writes, 0, "no table written after the endpoint mismatch");
  }

  /* Edge mesh: bring-up reads the configuration and touches no node. */
  fake_init(f, 0);
  CHECK_EQ(ori_noc_bringup(n, f, f->ep, NULL), ORI_NOC_OK, "bring-up of the edge mesh");
  CHECK_EQ(f->window_writes + f->window_reads, 0, "mesh bring-up uses no node access");
  CHECK_EQ(ori_noc_route_entry_write(n, 0, 1, 0, 0x8u, 0), ORI_NOC_ENOTABLE,
           "route entry on a mesh");
  g_tbl.num_routers = 16;
  CHECK_EQ(ori_noc_updown_load(n, &g_tbl), ORI_NOC_ENOTABLE, "load on a mesh");
}

/* Torus topology helpers: wraparound neighbours and facing ports, dimension-order routes
 * (minimal per dimension, ties to the positive direction), no up-down tables. */
static void test_torus(void)
{
  ori_noc_fabric_t fab;
  uint8_t ep[ORI_NOC_MAX_ROUTERS];
  uint32_t r;
  memset(&fab, 0, sizeof(fab));
  memset(ep, 0, sizeof(ep));
  fab.topo = ORI_NOC_TOPO_TORUS;
  fab.routing = ORI_NOC_ROUTE_XY;
  fab.mesh_x = 4;
  fab.mesh_y = 4;
  fab.num_routers = 16;
  CHECK_EQ(ori_noc_topo_num_routers(&fab), 16, "torus router count");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 3, ORI_NOC_PORT_EAST), 0, "torus 3.East wraps to 0");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 0, ORI_NOC_PORT_WEST), 3, "torus 0.West wraps to 3");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 13, ORI_NOC_PORT_NORTH), 1, "torus 13.North wraps to 1");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 2, ORI_NOC_PORT_SOUTH), 14, "torus 2.South wraps to 14");
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 5, ORI_NOC_PORT_EAST), 6, "torus 5.East is 6");
  CHECK_EQ(ori_noc_topo_facing_port(&fab, 3, ORI_NOC_PORT_EAST), ORI_NOC_PORT_WEST,
           "torus 3.East faces West");
  for (r = 0; r < 16; r++) {
    uint32_t p;
    for (p = ORI_NOC_PORT_NORTH; p <= ORI_NOC_PORT_WEST; p++) {
      const int n = ori_noc_topo_neighbor(&fab, r, p);
      const int fp = ori_noc_topo_facing_port(&fab, r, p);
      CHECK_EQ(n >= 0 && fp >= 0, 1, "torus: every network port has a neighbour");
      if (n >= 0 && fp >= 0) {
        CHECK_EQ(ori_noc_topo_neighbor(&fab, (uint32_t)n, (uint32_t)fp), (int)r,
                 "torus: the facing port leads back");
      }
    }
  }
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 0, 3), ORI_NOC_PORT_WEST, "torus 0 to 3: West, one hop");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 0, 2), ORI_NOC_PORT_EAST, "torus 0 to 2: tie, East");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 0, 15), ORI_NOC_PORT_WEST, "torus 0 to 15: x first");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 3, 15), ORI_NOC_PORT_SOUTH, "torus 3 to 15: South");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 1, 9), ORI_NOC_PORT_NORTH, "torus 1 to 9: tie, North");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 6, 6), ORI_NOC_PORT_LOCAL, "torus 6 to 6: Local");
  fab.routing = ORI_NOC_ROUTE_YX;
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 0, 15), ORI_NOC_PORT_SOUTH, "torus YX 0 to 15: y first");
  fab.routing = ORI_NOC_ROUTE_XY;
  fab.topo = ORI_NOC_TOPO_MESH;
  CHECK_EQ(ori_noc_topo_neighbor(&fab, 3, ORI_NOC_PORT_EAST), -1, "mesh 3.East: none");
  CHECK_EQ(ori_noc_topo_dor_port(&fab, 0, 3), ORI_NOC_PORT_EAST, "mesh 0 to 3: East");
  fab.topo = ORI_NOC_TOPO_TORUS;
  CHECK_EQ(ori_noc_updown_compute(&fab, ep, &g_tbl), ORI_NOC_ENOTABLE, "compute on a torus");
}

static void test_strerror(void)
{
  int e;
  unsigned unknown = 0;
  for (e = ORI_NOC_ESATURATED; e <= ORI_NOC_OK; e++) {
    if (strcmp(ori_noc_strerror(e), "unknown error") == 0) unknown++;
  }
  CHECK_EQ(unknown, 0, "every error code has a text");
  CHECK_EQ(strcmp(ori_noc_strerror(-99), "unknown error"), 0, "unknown code");
}

int main(void)
{
  test_init();
  test_chain();
  test_regions();
  test_compute();
  test_load_verify();
  test_torus();
  test_strerror();
  printf("%u passed, %u failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
