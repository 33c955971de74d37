/* ori_noc_drv_dpi.c: DPI-C bridge that runs the fabric's C driver from a SystemVerilog
 * testbench (imports in dv/common/ori_drv_dpi_pkg.sv; integration guide, "Driver").
 *
 * Two ways to reach the register block, one driver:
 *  - Direct: the imported context tasks (ori_drv_init, ori_drv_run_bringup, ...) run the
 *    driver at once, and its HAL calls the SystemVerilog-exported tasks ori_tb_apb_read and
 *    ori_tb_apb_write. Verilator refuses timing controls inside exported tasks, so there the
 *    exported tasks must complete in zero time (a register model or a back door).
 *  - Stepped: for an APB agent that takes simulation time. ori_drv_step_start starts a
 *    command on a driver thread; each ori_drv_step_next returns the next APB transfer the
 *    driver asks for, which the SystemVerilog side performs (ori_drv_dpi_pkg::ori_drv_run)
 *    and answers with ori_drv_step_rdata. The driver thread and the simulation run in strict
 *    alternation under one mutex, so the driver never runs while the simulation does and
 *    never calls into the simulator.
 *
 * Verilator compiles this file as C++; it is also plain C11 for the host build. One fabric
 * per simulation: the driver context is a single static instance.
 */
#if !defined(__cplusplus) && !defined(_POSIX_C_SOURCE)
#define _POSIX_C_SOURCE 200809L
#endif

#include <pthread.h>
#include <stddef.h>
#include <stdint.h>
#include <string.h>

#include "ori_noc_drv.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Exported by the testbench (export "DPI-C" task). IEEE 1800 gives an exported task an int
 * return value (disable status); Verilator declares it void. */
#ifdef VERILATOR
#define ORI_DRV_EXPORT_RET void
#else
#define ORI_DRV_EXPORT_RET int
#endif
extern ORI_DRV_EXPORT_RET ori_tb_apb_read(int addr, int *data);
extern ORI_DRV_EXPORT_RET ori_tb_apb_write(int addr, int data);

/* Commands shared by both ways (values of ori_drv_dpi_pkg::ori_drv_cmd_e). */
enum {
  ORI_DRV_CMD_INIT = 0,          /* ori_noc_init */
  ORI_DRV_CMD_BRINGUP = 1,       /* ori_noc_bringup with the endpoint table set before */
  ORI_DRV_CMD_NODE_READ = 2,     /* a0 node, a1 offset -> o0 value */
  ORI_DRV_CMD_NODE_WRITE = 3,    /* a0 node, a1 offset, a2 value */
  ORI_DRV_CMD_SET_REGION = 4,    /* a0 MI router, a1 region, a2 base, a3 limit, a4 dest,
                                    a5 enable */
  ORI_DRV_CMD_GET_REGION = 5,    /* a0 MI router, a1 region -> o0 base, o1 limit, o2 dest,
                                    o3 enable */
  ORI_DRV_CMD_UPDOWN_VERIFY = 6, /* verify the tables computed by the last bring-up */
  ORI_DRV_CMD_ROUTE_INJECT = 7,  /* a0 router, a1 dst, a2 phase: rewrite the entry with
                                    inverted parity */
  /* Interrupts, error logs (records in g_recs) */
  ORI_DRV_CMD_IRQ_SERVICE = 8,  /* a0 flags, a1 max records (0: all) -> o0 records,
                                   o1 IRQ_STATUS, o2 pending, o3 nodes read, out 4 IRQ_STATUS
                                   after the last walk, out 5 ERR_GROUP of the first walk,
                                   out 6 walks */
  ORI_DRV_CMD_IRQ_STATUS = 9,   /* -> o0 */
  ORI_DRV_CMD_IRQ_ENABLE = 10,  /* a0 mask */
  ORI_DRV_CMD_IRQ_TEST = 11,    /* a0 mask */
  ORI_DRV_CMD_CTRL_SET = 12,    /* a0 CTRL */
  ORI_DRV_CMD_CTRL_GET = 13,    /* -> o0 */
  ORI_DRV_CMD_ERRLOG_READ = 14, /* a0 node, a1 flags -> record 0; o0..o3 raw registers */
  ORI_DRV_CMD_ERRLOG_CLEAR = 15, /* a0 node, a1 what */
  ORI_DRV_CMD_ERR_COUNT = 16,    /* a0 node, a1 port, a2 kind -> o0 */
  ORI_DRV_CMD_NI_EVT_COUNT = 17, /* a0 node, a1 event bit -> o0 */
  /* Error injection (masks from ori_drv_set_inj_masks) */
  ORI_DRV_CMD_INJECT_ARM = 18,    /* a0 router, a1 port, a2 VC, a3 every, a4 site */
  ORI_DRV_CMD_INJECT_DISARM = 19, /* a0 router, a1 port */
  ORI_DRV_CMD_INJECT_CTRL = 20,   /* a0 router, a1 port -> o0 */
  ORI_DRV_CMD_INJECT_WAIT = 21,   /* a0 router, a1 port, a2 polls -> o0 */
  ORI_DRV_CMD_INJECT_ROUTE = 22,  /* a0 router, a1 dst, a2 phase */
  /* Counters */
  ORI_DRV_CMD_CNT_ENABLE = 23, /* a0 */
  ORI_DRV_CMD_CNT_FREEZE = 24, /* a0 */
  ORI_DRV_CMD_CNT_CLEAR = 25,
  ORI_DRV_CMD_CNT_CTRL = 26,  /* -> o0 */
  ORI_DRV_CMD_CNT_PORT = 27,  /* a0 router, a1 port -> o0 busy, o1 flits, o2 stalls */
  ORI_DRV_CMD_CNT_GATED = 28, /* a0 router -> o0 */
  ORI_DRV_CMD_CNT_NI = 29,    /* a0 router -> o0..o2 inj, out 4..6 ej */
  ORI_DRV_CMD_CNT_MI = 30,    /* a0 router -> o0..o3, out 4..8 */
  /* Quiesce, NI status */
  ORI_DRV_CMD_QUIESCE_REQUEST = 31, /* a0 mask */
  ORI_DRV_CMD_QUIESCE_RELEASE = 32, /* a0 mask */
  ORI_DRV_CMD_QUIESCE_WAIT = 33,    /* a0 mask, a1 polls -> o0 */
  ORI_DRV_CMD_QUIESCE_WAIT_RELEASE = 34, /* a0 mask, a1 polls -> o0 */
  ORI_DRV_CMD_QUIESCE_ACK = 35,          /* -> o0 */
  ORI_DRV_CMD_NI_STATUS = 36,            /* a0 router -> o0 status, o1 fenced count */
  ORI_DRV_CMD_SI_FENCE_CLEAR = 37,       /* a0 router */
  /* Timeouts */
  ORI_DRV_CMD_TIMEOUT_SET = 38, /* a0 MI limit, a1 prescale, a2 SI limit */
  ORI_DRV_CMD_TIMEOUT_GET = 39, /* -> o0, o1, o2 */
  /* Error group status */
  ORI_DRV_CMD_ERR_GROUP = 40, /* -> o0 ERR_GROUP */
  /* Link layer (ORI_NOC_ENOLINK without it); log record in g_link_rec */
  ORI_DRV_CMD_LINK_INJECT_ARM = 41,    /* a0 router, a1 port, a2 forward mode, a3 forward
                                          mask, a4 backward mode, a5 backward mask */
  ORI_DRV_CMD_LINK_INJECT_DISARM = 42, /* a0 router, a1 port */
  ORI_DRV_CMD_LINK_INJECT_CTRL = 43,   /* a0 router, a1 port -> o0 LINK_INJ_CTRL */
  ORI_DRV_CMD_LINK_INJECT_WAIT = 44,   /* a0 router, a1 port, a2 polls -> o0 LINK_INJ_CTRL */
  ORI_DRV_CMD_LINK_LOG_READ = 45,      /* a0 router, a1 flags -> o0 LINK_STATUS, o1
                                          LINK_FAILED, o2 LINK_CAP, o3 has counts */
  ORI_DRV_CMD_LINK_PORT_COUNTS = 46,   /* a0 router, a1 port -> o0 ctrl, o1 seq, o2 hdr, o3 pl,
                                          out 4 bwd, 5 retry, 6 replay, 7 failed */
  ORI_DRV_CMD_LINK_FAILED = 47,        /* a0 router -> o0 LINK_FAILED */
  ORI_DRV_CMD_LINK_STATUS = 48,        /* a0 router -> o0 LINK_STATUS (nothing cleared) */
  ORI_DRV_CMD_NUM = 49
};

#define ORI_DRV_NUM_ARGS 6
#define ORI_DRV_NUM_OUTS 16 /* o0..o3 and the extra words of ori_drv_out */
#define ORI_DRV_MAX_RECS 32

/* HAL contexts: which way the current command reaches the registers. */
static int g_way_direct;
static int g_way_stepped;

static ori_noc_t g_noc;
static ori_noc_updown_t g_tbl;
static int g_tbl_valid;
static uint8_t g_ep[ORI_NOC_MAX_ROUTERS];
static svScope g_scope;
static ori_noc_err_rec_t g_recs[ORI_DRV_MAX_RECS]; /* of the last service or error-log read */
static uint32_t g_num_recs;
static ori_noc_inj_t g_inj; /* masks of the next injection */
static ori_noc_link_rec_t g_link_rec; /* of the last link-log read */

/* ------------------------------------------------------------------------------------------ */
/* Stepped way: hand-over between the simulation and the driver thread                         */
/* ------------------------------------------------------------------------------------------ */
enum { TURN_SIM = 0, TURN_DRIVER = 1 };

static pthread_mutex_t g_mu = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t g_cv = PTHREAD_COND_INITIALIZER;
static int g_turn = TURN_SIM;
static int g_running;  /* a stepped command has started and not been collected */
static int g_finished; /* the driver thread has ended the command */
static pthread_t g_thread;
static int g_op_write;
static uint32_t g_op_addr;
static uint32_t g_op_wdata;
static uint32_t g_op_rdata;
static int g_cmd;
static uint32_t g_args[ORI_DRV_NUM_ARGS];
static uint32_t g_outs[ORI_DRV_NUM_OUTS];
static int g_result;

/* Called on the driver thread: post one transfer and wait for the simulation's answer. */
static uint32_t stepped_transfer(int write, uint32_t addr, uint32_t wdata)
{
  uint32_t rdata;
  pthread_mutex_lock(&g_mu);
  g_op_write = write;
  g_op_addr = addr;
  g_op_wdata = wdata;
  g_turn = TURN_SIM;
  pthread_cond_broadcast(&g_cv);
  while (g_turn != TURN_DRIVER) pthread_cond_wait(&g_cv, &g_mu);
  rdata = g_op_rdata;
  pthread_mutex_unlock(&g_mu);
  return rdata;
}

/* ------------------------------------------------------------------------------------------ */
/* HAL                                                                                         */
/* ------------------------------------------------------------------------------------------ */
uint32_t ori_hal_read32(void *ctx, uint32_t offset)
{
  int data = 0;
  if (ctx == &g_way_stepped) return stepped_transfer(0, offset, 0);
  if (g_scope != NULL) svSetScope(g_scope);
  ori_tb_apb_read((int)offset, &data);
  return (uint32_t)data;
}

void ori_hal_write32(void *ctx, uint32_t offset, uint32_t value)
{
  if (ctx == &g_way_stepped) {
    (void)stepped_transfer(1, offset, value);
    return;
  }
  if (g_scope != NULL) svSetScope(g_scope);
  ori_tb_apb_write((int)offset, (int)value);
}

/* ------------------------------------------------------------------------------------------ */
/* Commands                                                                                    */
/* ------------------------------------------------------------------------------------------ */
/* Commands of the link-layer functions. */
static int run_link_cmd(int cmd, const uint32_t *a, uint32_t *o)
{
  int rc;
  ori_noc_link_inj_t li;
  ori_noc_link_cnt_t lc;
  switch (cmd) {
    case ORI_DRV_CMD_LINK_INJECT_ARM:
      li.port = a[1];
      li.fwd_mode = a[2];
      li.fwd_mask = a[3];
      li.bwd_mode = a[4];
      li.bwd_mask = a[5];
      return ori_noc_link_inject_arm(&g_noc, a[0], &li);
    case ORI_DRV_CMD_LINK_INJECT_DISARM: return ori_noc_link_inject_disarm(&g_noc, a[0], a[1]);
    case ORI_DRV_CMD_LINK_INJECT_CTRL:
      return ori_noc_link_inject_ctrl(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_LINK_INJECT_WAIT:
      return ori_noc_link_inject_wait_fired(&g_noc, a[0], a[1], a[2], &o[0]);
    case ORI_DRV_CMD_LINK_LOG_READ:
      memset(&g_link_rec, 0, sizeof(g_link_rec));
      rc = ori_noc_link_log_read(&g_noc, a[0], a[1], &g_link_rec);
      o[0] = g_link_rec.status;
      o[1] = g_link_rec.failed_raw;
      o[2] = g_link_rec.cap_raw;
      o[3] = g_link_rec.has_counts;
      return rc;
    case ORI_DRV_CMD_LINK_PORT_COUNTS:
      memset(&lc, 0, sizeof(lc));
      rc = ori_noc_link_port_counts(&g_noc, a[0], a[1], &lc);
      o[0] = lc.ctrl;
      o[1] = lc.seq;
      o[2] = lc.hdr;
      o[3] = lc.pl;
      o[4] = lc.bwd;
      o[5] = lc.retry;
      o[6] = lc.replay;
      o[7] = lc.failed;
      return rc;
    case ORI_DRV_CMD_LINK_FAILED: return ori_noc_link_failed(&g_noc, a[0], &o[0]);
    case ORI_DRV_CMD_LINK_STATUS: return ori_noc_link_status(&g_noc, a[0], &o[0]);
    default: return ORI_NOC_EINVAL;
  }
}

/* Commands of the reliability, counter, quiesce and timeout functions. */
static int run_rel_cmd(int cmd, const uint32_t *a, uint32_t *o)
{
  int rc;
  ori_noc_irq_result_t res;
  ori_noc_port_cnt_t pc;
  ori_noc_ni_cnt_t nc;
  ori_noc_mi_cnt_t mc;
  uint32_t k;
  switch (cmd) {
    case ORI_DRV_CMD_IRQ_SERVICE:
      g_num_recs = 0;
      memset(&res, 0, sizeof(res));
      rc = ori_noc_irq_service(&g_noc, a[0], g_recs,
                               (a[1] == 0 || a[1] > ORI_DRV_MAX_RECS) ? ORI_DRV_MAX_RECS : a[1],
                               &res);
      g_num_recs = res.num_recs;
      o[0] = res.num_recs;
      o[1] = res.irq_status;
      o[2] = res.pending;
      o[3] = res.nodes_read;
      o[4] = res.irq_status_after;
      o[5] = res.group;
      o[6] = res.passes;
      o[7] = res.link_recs;
      o[8] = res.link_captures;
      o[9] = res.link_failed;
      return rc;
    case ORI_DRV_CMD_IRQ_STATUS: return ori_noc_irq_status(&g_noc, &o[0]);
    case ORI_DRV_CMD_IRQ_ENABLE: return ori_noc_irq_enable(&g_noc, a[0]);
    case ORI_DRV_CMD_IRQ_TEST: return ori_noc_irq_test(&g_noc, a[0]);
    case ORI_DRV_CMD_CTRL_SET: return ori_noc_ctrl_set(&g_noc, a[0]);
    case ORI_DRV_CMD_CTRL_GET: return ori_noc_ctrl_get(&g_noc, &o[0]);
    case ORI_DRV_CMD_ERRLOG_READ:
      g_num_recs = 0;
      rc = ori_noc_errlog_read(&g_noc, a[0], a[1], &g_recs[0]);
      if (rc == ORI_NOC_OK) g_num_recs = 1;
      o[0] = g_recs[0].status;
      o[1] = g_recs[0].cap_kind_raw;
      o[2] = g_recs[0].cap_info_raw;
      o[3] = g_recs[0].cap_ni_raw;
      return rc;
    case ORI_DRV_CMD_ERRLOG_CLEAR: return ori_noc_errlog_clear(&g_noc, a[0], a[1]);
    case ORI_DRV_CMD_ERR_COUNT: return ori_noc_err_count(&g_noc, a[0], a[1], a[2], &o[0]);
    case ORI_DRV_CMD_NI_EVT_COUNT: return ori_noc_ni_evt_count(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_INJECT_ARM:
      g_inj.port = a[1];
      g_inj.vc = a[2];
      g_inj.every = a[3];
      g_inj.site = a[4];
      return ori_noc_inject_arm(&g_noc, a[0], &g_inj);
    case ORI_DRV_CMD_INJECT_DISARM: return ori_noc_inject_disarm(&g_noc, a[0], a[1]);
    case ORI_DRV_CMD_INJECT_CTRL: return ori_noc_inject_ctrl(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_INJECT_WAIT:
      return ori_noc_inject_wait_fired(&g_noc, a[0], a[1], a[2], &o[0]);
    case ORI_DRV_CMD_INJECT_ROUTE: return ori_noc_inject_route_parity(&g_noc, a[0], a[1], a[2]);
    case ORI_DRV_CMD_CNT_ENABLE: return ori_noc_cnt_enable(&g_noc, a[0] != 0);
    case ORI_DRV_CMD_CNT_FREEZE: return ori_noc_cnt_freeze(&g_noc, a[0] != 0);
    case ORI_DRV_CMD_CNT_CLEAR: return ori_noc_cnt_clear(&g_noc);
    case ORI_DRV_CMD_CNT_CTRL: return ori_noc_cnt_ctrl(&g_noc, &o[0]);
    case ORI_DRV_CMD_CNT_PORT:
      memset(&pc, 0, sizeof(pc));
      rc = ori_noc_cnt_port(&g_noc, a[0], a[1], &pc);
      o[0] = pc.busy;
      o[1] = pc.flits;
      o[2] = pc.stalls;
      return rc;
    case ORI_DRV_CMD_CNT_GATED: return ori_noc_cnt_gated(&g_noc, a[0], &o[0]);
    case ORI_DRV_CMD_CNT_NI:
      memset(&nc, 0, sizeof(nc));
      rc = ori_noc_cnt_ni(&g_noc, a[0], &nc);
      for (k = 0; k < ORI_NOC_NUM_CLASSES; k++) {
        o[k] = nc.inj[k];
        o[4 + k] = nc.ej[k];
      }
      return rc;
    case ORI_DRV_CMD_CNT_MI:
      memset(&mc, 0, sizeof(mc));
      rc = ori_noc_cnt_mi(&g_noc, a[0], &mc);
      o[0] = mc.rd_count;
      o[1] = mc.rd_lat_sum;
      o[2] = mc.rd_lat_max;
      o[3] = mc.wr_count;
      o[4] = mc.wr_lat_sum;
      o[5] = mc.wr_lat_max;
      o[8] = (uint32_t)ori_noc_mi_avg_latency(&mc, &o[6], &o[7]);
      return rc;
    case ORI_DRV_CMD_QUIESCE_REQUEST: return ori_noc_quiesce_request(&g_noc, a[0]);
    case ORI_DRV_CMD_QUIESCE_RELEASE: return ori_noc_quiesce_release(&g_noc, a[0]);
    case ORI_DRV_CMD_QUIESCE_WAIT: return ori_noc_quiesce_wait(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_QUIESCE_WAIT_RELEASE:
      return ori_noc_quiesce_wait_release(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_QUIESCE_ACK: return ori_noc_quiesce_ack(&g_noc, &o[0]);
    case ORI_DRV_CMD_NI_STATUS: return ori_noc_ni_status(&g_noc, a[0], &o[0], &o[1]);
    case ORI_DRV_CMD_SI_FENCE_CLEAR: return ori_noc_si_fence_clear(&g_noc, a[0]);
    case ORI_DRV_CMD_TIMEOUT_SET: return ori_noc_timeout_set(&g_noc, a[0], a[1], a[2]);
    case ORI_DRV_CMD_TIMEOUT_GET: return ori_noc_timeout_get(&g_noc, &o[0], &o[1], &o[2]);
    case ORI_DRV_CMD_ERR_GROUP: return ori_noc_err_group(&g_noc, &o[0]);
    default: return run_link_cmd(cmd, a, o);
  }
}

static int run_cmd(void *way, int cmd, const uint32_t *a, uint32_t *o)
{
  int rc;
  int enable = 0;
  memset(o, 0, ORI_DRV_NUM_OUTS * sizeof(*o));
  /* The HAL context is chosen per command; the fabric description stays. */
  g_noc.hal_ctx = way;
  switch (cmd) {
    case ORI_DRV_CMD_INIT: return ori_noc_init(&g_noc, way);
    case ORI_DRV_CMD_BRINGUP:
      g_tbl_valid = 0;
      rc = ori_noc_bringup(&g_noc, way, g_ep, &g_tbl);
      g_tbl_valid = (rc == ORI_NOC_OK && g_noc.fabric.routing == ORI_NOC_ROUTE_UPDOWN);
      return rc;
    case ORI_DRV_CMD_NODE_READ: return ori_noc_node_read(&g_noc, a[0], a[1], &o[0]);
    case ORI_DRV_CMD_NODE_WRITE: return ori_noc_node_write(&g_noc, a[0], a[1], a[2]);
    case ORI_DRV_CMD_SET_REGION:
      return ori_noc_set_region(&g_noc, a[0], a[1], a[2], a[3], a[4], a[5] != 0);
    case ORI_DRV_CMD_GET_REGION:
      rc = ori_noc_get_region(&g_noc, a[0], a[1], &o[0], &o[1], &o[2], &enable);
      o[3] = (uint32_t)enable;
      return rc;
    case ORI_DRV_CMD_UPDOWN_VERIFY:
      if (!g_tbl_valid) return ORI_NOC_ESTATE;
      return ori_noc_updown_verify(&g_noc, &g_tbl);
    case ORI_DRV_CMD_ROUTE_INJECT:
      if (!g_tbl_valid || a[0] >= g_tbl.num_routers || a[1] >= g_tbl.num_routers ||
          a[2] >= ORI_NOC_NUM_PHASES) {
        return g_tbl_valid ? ORI_NOC_EINVAL : ORI_NOC_ESTATE;
      }
      return ori_noc_route_entry_write(&g_noc, a[0], a[1], a[2], g_tbl.entry[a[0]][a[1]][a[2]],
                                       1);
    default: return run_rel_cmd(cmd, a, o);
  }
}

static int run_direct(int cmd, const uint32_t *a, uint32_t *o)
{
  if (g_running) return ORI_NOC_ESTATE; /* a stepped command owns the driver */
  return run_cmd(&g_way_direct, cmd, a, o);
}

/* ------------------------------------------------------------------------------------------ */
/* Functions without register access                                                           */
/* ------------------------------------------------------------------------------------------ */

/* Scope of the module that exports ori_tb_apb_read and ori_tb_apb_write, for callers whose
 * own scope does not hold the exports. 0, or -1 when the name is not a scope. */
int ori_drv_set_scope(const char *scope_name)
{
  svScope s = svGetScopeFromName(scope_name);
  if (s == NULL) return -1;
  g_scope = s;
  return 0;
}

/* Endpoint table entry (ori_noc_ep_e) of one router, used by the next bring-up. */
int ori_drv_set_endpoint(int router, int kind)
{
  if (router < 0 || router >= (int)ORI_NOC_MAX_ROUTERS || kind < ORI_NOC_EP_NONE ||
      kind > ORI_NOC_EP_SI_AXI4_LITE) {
    return ORI_NOC_EINVAL;
  }
  g_ep[router] = (uint8_t)kind;
  return ORI_NOC_OK;
}

/* Entry {valid, port} computed by the last successful bring-up; -1 when none. */
int ori_drv_table_entry(int router, int dst, int phase)
{
  if (!g_tbl_valid || router < 0 || dst < 0 || phase < 0 ||
      router >= (int)g_tbl.num_routers || dst >= (int)g_tbl.num_routers ||
      phase >= (int)ORI_NOC_NUM_PHASES) {
    return -1;
  }
  return g_tbl.entry[router][dst][phase];
}

/* Fabric description read by the last init: 0 topology, 1 routing, 2 routers, 3 mesh x,
 * 4 mesh y, 5 ring size, 6 endpoints, 7 MIs, 8 SIs, 9 link layer; -1 before init or for
 * another index. */
int ori_drv_fabric(int field)
{
  const ori_noc_fabric_t *f = &g_noc.fabric;
  if (!g_noc.initialized) return -1;
  switch (field) {
    case 0: return (int)f->topo;
    case 1: return (int)f->routing;
    case 2: return (int)f->num_routers;
    case 3: return (int)f->mesh_x;
    case 4: return (int)f->mesh_y;
    case 5: return (int)f->ring_size;
    case 6: return (int)f->num_ep;
    case 7: return (int)f->num_mi;
    case 8: return (int)f->num_si;
    case 9: return (int)f->link_retry;
    default: return -1;
  }
}

const char *ori_drv_strerror(int err) { return ori_noc_strerror(err); }

/* Masks of the next injection command. */
void ori_drv_set_inj_masks(int hdr, int pl0, int pl1, int pl2, int pl3)
{
  g_inj.hdr_mask = (uint32_t)hdr;
  g_inj.pl_mask[0] = (uint32_t)pl0;
  g_inj.pl_mask[1] = (uint32_t)pl1;
  g_inj.pl_mask[2] = (uint32_t)pl2;
  g_inj.pl_mask[3] = (uint32_t)pl3;
}

/* Output word i of the last command (words 0..3 are o0..o3); 0 out of range. */
int ori_drv_out(int i)
{
  if (i < 0 || i >= ORI_DRV_NUM_OUTS) return 0;
  return (int)g_outs[i];
}

int ori_drv_num_recs(void) { return (int)g_num_recs; }

/* Field of record idx of the last service or error-log read (ori_drv_dpi_pkg OriDrvRec*);
 * -1 out of range. */
int ori_drv_rec(int idx, int field)
{
  const ori_noc_err_rec_t *r;
  if (idx < 0 || (uint32_t)idx >= g_num_recs) return -1;
  r = &g_recs[idx];
  if (field >= 32 && field < 32 + (int)(ORI_NOC_LOG_PORTS * ORI_NOC_ERR_KINDS)) {
    return r->cnt[(field - 32) / (int)ORI_NOC_ERR_KINDS][(field - 32) % (int)ORI_NOC_ERR_KINDS];
  }
  if (field >= 68 && field < 68 + (int)ORI_NOC_NI_EVT_KINDS) return r->ni_cnt[field - 68];
  switch (field) {
    case 0: return (int)r->node;
    case 1: return (int)r->status;
    case 2: return r->captured;
    case 3: return r->overflow;
    case 4: return r->cnt_overflow;
    case 5: return r->timeout;
    case 6: return r->kind;
    case 7: return r->port;
    case 8: return r->vc;
    case 9: return r->syndrome;
    case 10: return r->src;
    case 11: return r->dst;
    case 12: return r->ni_evt;
    case 13: return r->has_counts;
    case 14: return (int)r->cap_kind_raw;
    case 15: return (int)r->cap_info_raw;
    case 16: return (int)r->cap_ni_raw;
    case 17: return r->has_link;
    case 18: return (int)r->link.status;
    case 19: return r->link.captured;
    case 20: return r->link.overflow;
    case 21: return r->link.cnt_overflow;
    case 22: return r->link.failed;
    case 23: return r->link.kind;
    case 24: return r->link.port;
    case 25: return r->link.exp_seq;
    case 26: return r->link.rcv_seq;
    case 27: return (int)r->link.failed_raw;
    case 28: return (int)r->link.cap_raw;
    case 29: return r->link.has_counts;
    default: break;
  }
  if (field >= 80 && field < 80 + (int)(ORI_NOC_LOG_PORTS * ORI_NOC_LINK_CNT_KINDS)) {
    return r->link.cnt[(field - 80) / (int)ORI_NOC_LINK_CNT_KINDS]
                      [(field - 80) % (int)ORI_NOC_LINK_CNT_KINDS];
  }
  return -1;
}

/* Field of the last OriDrvCmdLinkLogRead's record (the OriDrvRecLink* numbering of
 * ori_drv_rec, 18 .. 29 and 80 + 7 * port + kind); -1 for another field. */
int ori_drv_link_rec(int field)
{
  const ori_noc_link_rec_t *l = &g_link_rec;
  if (field >= 80 && field < 80 + (int)(ORI_NOC_LOG_PORTS * ORI_NOC_LINK_CNT_KINDS)) {
    return l->cnt[(field - 80) / (int)ORI_NOC_LINK_CNT_KINDS]
                 [(field - 80) % (int)ORI_NOC_LINK_CNT_KINDS];
  }
  switch (field) {
    case 18: return (int)l->status;
    case 19: return l->captured;
    case 20: return l->overflow;
    case 21: return l->cnt_overflow;
    case 22: return l->failed;
    case 23: return l->kind;
    case 24: return l->port;
    case 25: return l->exp_seq;
    case 26: return l->rcv_seq;
    case 27: return (int)l->failed_raw;
    case 28: return (int)l->cap_raw;
    case 29: return l->has_counts;
    default: return -1;
  }
}

/* Injection mask bits of a link-word field (ori_noc_link_field_mask of the initialized
 * fabric: field ori_noc_link_field_e, vc for valid and credit, bits of the field); the mask,
 * or -1 before init or for an invalid field, VC or bit. */
int ori_drv_link_field_mask(int field, int vc, int bits)
{
  uint32_t m = 0;
  if (!g_noc.initialized || field < 0 || vc < 0 ||
      ori_noc_link_field_mask(&g_noc.fabric, (uint32_t)field, (uint32_t)vc, (uint32_t)bits,
                              &m) != ORI_NOC_OK) {
    return -1;
  }
  return (int)m;
}

/* Link-word widths of the initialized fabric: which 0 forward codeword, 1 backward codeword,
 * 2 credit count; -1 before init or for another index. */
int ori_drv_link_width(int which)
{
  ori_noc_link_layout_t l;
  if (!g_noc.initialized || ori_noc_link_layout(&g_noc.fabric, &l) != ORI_NOC_OK) return -1;
  if (which == 0) return (int)l.fwd_w;
  if (which == 1) return (int)l.bwd_w;
  if (which == 2) return (int)l.cred_w;
  return -1;
}

/* Endpoint index of a router in the endpoint table set with ori_drv_set_endpoint. */
int ori_drv_ep_index(int router)
{
  if (router < 0) return -1;
  return ori_noc_ep_index(&g_noc, g_ep, (uint32_t)router);
}

/* Codeword width of the initialized fabric: which 0 header, 1 payload; -1 before init. */
int ori_drv_codeword_width(int which)
{
  uint32_t h = 0;
  uint32_t p = 0;
  if (!g_noc.initialized || ori_noc_codeword_widths(&g_noc.fabric, &h, &p) != ORI_NOC_OK) {
    return -1;
  }
  if (which == 0) return (int)h;
  if (which == 1) return (int)p;
  return -1;
}

/* ------------------------------------------------------------------------------------------ */
/* Direct way: imported context tasks. Each returns 0 (not disabled).                          */
/* ------------------------------------------------------------------------------------------ */
int ori_drv_init(int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  *result = run_direct(ORI_DRV_CMD_INIT, a, o);
  return 0;
}

int ori_drv_run_bringup(int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  *result = run_direct(ORI_DRV_CMD_BRINGUP, a, o);
  return 0;
}

int ori_drv_node_read(int node, int offset, int *value, int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  a[0] = (uint32_t)node;
  a[1] = (uint32_t)offset;
  *result = run_direct(ORI_DRV_CMD_NODE_READ, a, o);
  *value = (int)o[0];
  return 0;
}

int ori_drv_node_write(int node, int offset, int value, int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  a[0] = (uint32_t)node;
  a[1] = (uint32_t)offset;
  a[2] = (uint32_t)value;
  *result = run_direct(ORI_DRV_CMD_NODE_WRITE, a, o);
  return 0;
}

int ori_drv_set_region(int mi_router, int region, int base, int limit, int dest, int enable,
                       int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  a[0] = (uint32_t)mi_router;
  a[1] = (uint32_t)region;
  a[2] = (uint32_t)base;
  a[3] = (uint32_t)limit;
  a[4] = (uint32_t)dest;
  a[5] = (uint32_t)enable;
  *result = run_direct(ORI_DRV_CMD_SET_REGION, a, o);
  return 0;
}

int ori_drv_get_region(int mi_router, int region, int *base, int *limit, int *dest, int *enable,
                       int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  a[0] = (uint32_t)mi_router;
  a[1] = (uint32_t)region;
  *result = run_direct(ORI_DRV_CMD_GET_REGION, a, o);
  *base = (int)o[0];
  *limit = (int)o[1];
  *dest = (int)o[2];
  *enable = (int)o[3];
  return 0;
}

int ori_drv_updown_verify(int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  *result = run_direct(ORI_DRV_CMD_UPDOWN_VERIFY, a, o);
  return 0;
}

/* Any command, direct way: outputs o0..o3 (the other words through ori_drv_out). */
int ori_drv_call(int cmd, int a0, int a1, int a2, int a3, int a4, int a5, int *o0, int *o1,
                 int *o2, int *o3, int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS];
  a[0] = (uint32_t)a0;
  a[1] = (uint32_t)a1;
  a[2] = (uint32_t)a2;
  a[3] = (uint32_t)a3;
  a[4] = (uint32_t)a4;
  a[5] = (uint32_t)a5;
  if (cmd < 0 || cmd >= ORI_DRV_CMD_NUM) {
    memset(g_outs, 0, sizeof(g_outs));
    *result = ORI_NOC_EINVAL;
  } else {
    *result = run_direct(cmd, a, g_outs);
  }
  *o0 = (int)g_outs[0];
  *o1 = (int)g_outs[1];
  *o2 = (int)g_outs[2];
  *o3 = (int)g_outs[3];
  return 0;
}

int ori_drv_inject_route_parity(int router, int dst, int phase, int *result)
{
  uint32_t a[ORI_DRV_NUM_ARGS] = {0};
  uint32_t *o = g_outs;
  a[0] = (uint32_t)router;
  a[1] = (uint32_t)dst;
  a[2] = (uint32_t)phase;
  *result = run_direct(ORI_DRV_CMD_ROUTE_INJECT, a, o);
  return 0;
}

/* ------------------------------------------------------------------------------------------ */
/* Stepped way: imported functions (they never call an exported task)                          */
/* ------------------------------------------------------------------------------------------ */
static void *driver_thread(void *arg)
{
  int rc;
  (void)arg;
  pthread_mutex_lock(&g_mu);
  while (g_turn != TURN_DRIVER) pthread_cond_wait(&g_cv, &g_mu);
  pthread_mutex_unlock(&g_mu);
  rc = run_cmd(&g_way_stepped, g_cmd, g_args, g_outs);
  pthread_mutex_lock(&g_mu);
  g_result = rc;
  g_finished = 1;
  g_turn = TURN_SIM;
  pthread_cond_broadcast(&g_cv);
  pthread_mutex_unlock(&g_mu);
  return NULL;
}

/* Start a command on the driver thread. 0, or -1 when a command is still running or the
 * thread cannot be created. */
int ori_drv_step_start(int cmd, int a0, int a1, int a2, int a3, int a4, int a5)
{
  if (g_running || cmd < 0 || cmd >= ORI_DRV_CMD_NUM) return -1;
  g_cmd = cmd;
  g_args[0] = (uint32_t)a0;
  g_args[1] = (uint32_t)a1;
  g_args[2] = (uint32_t)a2;
  g_args[3] = (uint32_t)a3;
  g_args[4] = (uint32_t)a4;
  g_args[5] = (uint32_t)a5;
  g_finished = 0;
  g_turn = TURN_SIM;
  if (pthread_create(&g_thread, NULL, driver_thread, NULL) != 0) return -1;
  g_running = 1;
  return 0;
}

/* Let the driver run to its next transfer. 1: a transfer is asked for (write, addr, wdata);
 * answer a read with ori_drv_step_rdata before the next call. 0: the command has ended
 * (ori_drv_step_result). -1: no command running. */
int ori_drv_step_next(int *write, int *addr, int *wdata)
{
  int finished;
  if (!g_running) return -1;
  pthread_mutex_lock(&g_mu);
  g_turn = TURN_DRIVER;
  pthread_cond_broadcast(&g_cv);
  while (g_turn != TURN_SIM) pthread_cond_wait(&g_cv, &g_mu);
  finished = g_finished;
  *write = g_op_write;
  *addr = (int)g_op_addr;
  *wdata = (int)g_op_wdata;
  pthread_mutex_unlock(&g_mu);
  if (finished) {
    pthread_join(g_thread, NULL);
    g_running = 0;
    g_finished = 0;
    g_op_rdata = 0;
    return 0;
  }
  return 1;
}

void ori_drv_step_rdata(int rdata) { g_op_rdata = (uint32_t)rdata; }

/* Result code and outputs of the command that ended last. */
int ori_drv_step_result(int *o0, int *o1, int *o2, int *o3)
{
  *o0 = (int)g_outs[0];
  *o1 = (int)g_outs[1];
  *o2 = (int)g_outs[2];
  *o3 = (int)g_outs[3];
  return g_result;
}

#ifdef __cplusplus
}
#endif
