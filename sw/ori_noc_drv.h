/* ori_noc_drv.h: bring-up driver of the Oriole-NoC fabric.
 *
 * The driver reads the identification and configuration registers, reaches the node registers
 * (MI address regions, up-down route tables) through the status-chain window of the global
 * register block, and computes, loads and verifies the up-down tables of ring and hybrid
 * fabrics. Register names and offsets are those of ori_regs.h (generated from the SystemRDL
 * source); node register layouts are those of the router and AXI network interface
 * specifications. Integration guide, section "Driver", describes the API.
 *
 * Plain C11. No dynamic allocation; every wait on the hardware is a bounded poll loop. All
 * register access goes through the two HAL functions below, which the platform supplies.
 * Every function returns ORI_NOC_OK (0) or a negative ori_noc_err_e code.
 */
#ifndef ORI_NOC_DRV_H
#define ORI_NOC_DRV_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------------------------
 * HAL, supplied by the platform: one 32-bit access to the global register block at a byte
 * offset from its base (ID is offset 0). ctx is the pointer given to ori_noc_init.
 * ------------------------------------------------------------------------------------------- */
uint32_t ori_hal_read32(void *ctx, uint32_t offset);
void ori_hal_write32(void *ctx, uint32_t offset, uint32_t value);

/* ---------------------------------------------------------------------------------------------
 * Limits and encodings (register specification; router and AXI network interface
 * specifications, "Node registers" and "Address decode").
 * ------------------------------------------------------------------------------------------- */
#define ORI_NOC_ID_VALUE 0x4F52494Eu /* ASCII "ORIN" */
#define ORI_NOC_VERSION_MAJOR 1u     /* major version this driver supports */

#define ORI_NOC_MAX_ROUTERS 32u /* node field of CHAIN_ADDR is 5 bits */
#define ORI_NOC_NUM_PORTS 5u
#define ORI_NOC_NUM_PHASES 2u
#define ORI_NOC_NUM_REGIONS 16u
#define ORI_NOC_NODE_OFFSET_MAX 0xFFFu /* CHAIN_ADDR.offset is 12 bits */

/* Default bound of every poll loop, in CHAIN_STATUS reads. One APB read through the clock
 * crossing takes several NoC cycles, and the chain master ends every access (answer or
 * time-out) within 64 + 4 * 32 NoC cycles, so this bound is never reached by a working
 * register block. ori_noc_t.poll_limit may be changed after ori_noc_init. */
#ifndef ORI_NOC_POLL_LIMIT
#define ORI_NOC_POLL_LIMIT 1000u
#endif

/* Router ports (Local 0, North 1 = +y, East 2 = +x, South 3, West 4). */
typedef enum {
  ORI_NOC_PORT_LOCAL = 0,
  ORI_NOC_PORT_NORTH = 1,
  ORI_NOC_PORT_EAST = 2,
  ORI_NOC_PORT_SOUTH = 3,
  ORI_NOC_PORT_WEST = 4
} ori_noc_port_e;

/* Route phase: up (injected locally or arrived over an up link), down (arrived over a down
 * link: only down links may follow). */
typedef enum { ORI_NOC_PHASE_UP = 0, ORI_NOC_PHASE_DOWN = 1 } ori_noc_phase_e;

/* CFG_TOPO.topo and CFG_TOPO.routing encodings. */
typedef enum {
  ORI_NOC_TOPO_MESH = 0,
  ORI_NOC_TOPO_RING = 1,
  ORI_NOC_TOPO_HYBRID = 2
} ori_noc_topo_e;
typedef enum {
  ORI_NOC_ROUTE_XY = 0,
  ORI_NOC_ROUTE_YX = 1,
  ORI_NOC_ROUTE_UPDOWN = 2
} ori_noc_routing_e;

/* Endpoint kind per router (the values of ori_pkg::ep_e). The configuration registers do not
 * hold the endpoint table; functions that need it take it as an argument. */
typedef enum {
  ORI_NOC_EP_NONE = 0,
  ORI_NOC_EP_MI_AXI4 = 1,
  ORI_NOC_EP_MI_AXI4_LITE = 2,
  ORI_NOC_EP_SI_AXI4 = 3,
  ORI_NOC_EP_SI_AXI4_LITE = 4
} ori_noc_ep_e;

/* MI address region node registers: region i at 16 * i; +0 base, +4 limit (inclusive),
 * +8 {enable[31], dest[4:0]}. */
#define ORI_NOC_MI_REGION_STRIDE 16u
#define ORI_NOC_MI_REG_BASE 0x0u
#define ORI_NOC_MI_REG_LIMIT 0x4u
#define ORI_NOC_MI_REG_CTRL 0x8u
#define ORI_NOC_MI_CTRL_ENABLE 0x80000000u
#define ORI_NOC_MI_CTRL_DEST_MASK 0x1Fu

/* Router route-table node registers: entry (dst, phase) at 0x400 + 4 * (2 * dst + phase).
 * Entry {valid[3], port[2:0]}; write bit 8 stores the inverted parity (error injection);
 * read bit 4 is the stored parity, bit 5 is set when the entry fails its parity check. */
#define ORI_NOC_ROUTE_TBL_BASE 0x400u
#define ORI_NOC_ROUTE_ENTRY_VALID 0x8u
#define ORI_NOC_ROUTE_ENTRY_PORT_MASK 0x7u
#define ORI_NOC_ROUTE_ENTRY_MASK 0xFu
#define ORI_NOC_ROUTE_WR_INJECT_PARITY 0x100u
#define ORI_NOC_ROUTE_RD_PARITY 0x10u
#define ORI_NOC_ROUTE_RD_PARITY_ERR 0x20u
#define ORI_NOC_ROUTE_ENTRY_INVALID 0x0u /* {valid 0, port Local} */

/* Error codes. */
typedef enum {
  ORI_NOC_OK = 0,
  ORI_NOC_EINVAL = -1,    /* argument out of range, or a null pointer */
  ORI_NOC_EID = -2,       /* ID register is not "ORIN" */
  ORI_NOC_EVERSION = -3,  /* VERSION major differs from ORI_NOC_VERSION_MAJOR */
  ORI_NOC_ECONFIG = -4,   /* configuration registers inconsistent or beyond the limits */
  ORI_NOC_EBUSY = -5,     /* CHAIN_STATUS.busy did not fall before an access could start */
  ORI_NOC_ETIMEOUT = -6,  /* an access did not complete within poll_limit status reads */
  ORI_NOC_ECHAIN = -7,    /* CHAIN_STATUS.err: the node answered err, or no answer came
                             within the chain master's time-out */
  ORI_NOC_EOVERRUN = -8,  /* CHAIN_STATUS.overrun set during the access (cleared) */
  ORI_NOC_EVERIFY = -9,   /* a read-back differs from what was written */
  ORI_NOC_EPARITY = -10,  /* a route-table entry reads back with its parity-error bit set */
  ORI_NOC_ENOTABLE = -11, /* the fabric has no up-down tables (dimension-order mesh) */
  ORI_NOC_ESTATE = -12    /* the context was not initialized by ori_noc_init */
} ori_noc_err_e;

/* Fabric description, read from CFG_TOPO, CFG_WIDTH and CFG_EP. */
typedef struct {
  uint32_t topo;    /* ori_noc_topo_e */
  uint32_t routing; /* ori_noc_routing_e */
  uint32_t num_routers;
  uint32_t mesh_x; /* mesh columns (mesh, hybrid) */
  uint32_t mesh_y; /* mesh rows (mesh, hybrid) */
  uint32_t ring_size; /* ring routers (ring, hybrid) */
  uint32_t flit_data_w;
  uint32_t axi_data_w;
  uint32_t vc_depth;
  uint32_t num_ep;
  uint32_t num_mi;
  uint32_t num_si;
} ori_noc_fabric_t;

/* Driver context. Filled by ori_noc_init; the caller owns the storage. */
typedef struct {
  void *hal_ctx; /* passed to every HAL call */
  uint32_t id;
  uint32_t version;
  ori_noc_fabric_t fabric;
  uint32_t poll_limit; /* bound of every poll loop, in CHAIN_STATUS reads */
  int initialized;
  /* Diagnostics of the last failed access or read-back (valid when a call failed). */
  uint32_t fail_node;
  uint32_t fail_offset;
  uint32_t fail_status; /* CHAIN_STATUS at the failure, 0 for a read-back mismatch */
  uint32_t fail_rdata;  /* read-back value of a mismatch */
  uint32_t stale_overruns; /* overrun flags found set before an access, and cleared */
} ori_noc_t;

/* Up-down tables of a whole fabric: entry[router][dst][phase] = {valid[3], port[2:0]}, and
 * the phase label of every input port. Computed by ori_noc_updown_compute, or filled by the
 * caller as data (then in_phase and level are not used by the load and verify functions). */
typedef struct {
  uint32_t num_routers;
  uint8_t entry[ORI_NOC_MAX_ROUTERS][ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_PHASES];
  uint8_t in_phase[ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_PORTS]; /* absent port and Local: up */
  uint8_t level[ORI_NOC_MAX_ROUTERS]; /* breadth-first distance from router 0 */
} ori_noc_updown_t;

/* ---------------------------------------------------------------------------------------------
 * API
 * ------------------------------------------------------------------------------------------- */

/* Check ID and VERSION, read the configuration registers into noc->fabric. Clears a stale
 * CHAIN_STATUS.overrun. */
int ori_noc_init(ori_noc_t *noc, void *hal_ctx);

/* One status-chain access: node = router index, offset = node register byte offset
 * (0x000-0x3FF NI, 0x400-0x7FF router), 4-byte aligned. */
int ori_noc_node_read(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value);
int ori_noc_node_write(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value);

/* Program MI address region `region` of the MI at router mi_router: base and limit (inclusive)
 * byte addresses, destination router, enable. The region is disabled first, then base, limit
 * and {enable, dest} are written, then all three are read back (ORI_NOC_EVERIFY on a
 * difference). Call only while the MI is quiet. */
int ori_noc_set_region(ori_noc_t *noc, uint32_t mi_router, uint32_t region, uint32_t base,
                       uint32_t limit, uint32_t dest, int enable);
/* Read one region back; any output pointer may be null. */
int ori_noc_get_region(ori_noc_t *noc, uint32_t mi_router, uint32_t region, uint32_t *base,
                       uint32_t *limit, uint32_t *dest, int *enable);

/* Compute the up-down tables of a ring or hybrid fabric (model specification, "Up-down
 * tables"): root router 0, breadth-first levels, link orientation, first hop of a shortest
 * legal path per (router, dst, phase), ties by the lowest port; destinations without an
 * endpoint get invalid entries. ep_kind[r] is the ori_noc_ep_e of router r, for r below
 * fabric->num_routers. ORI_NOC_ENOTABLE for a mesh. */
int ori_noc_updown_compute(const ori_noc_fabric_t *fabric, const uint8_t *ep_kind,
                           ori_noc_updown_t *tbl);

/* Write every entry of every router (tbl->num_routers must equal the fabric's), and read each
 * back: ORI_NOC_EVERIFY on a different entry, ORI_NOC_EPARITY on a parity-error bit. Call only
 * while the fabric is idle. load does not read back; verify does not write. */
int ori_noc_updown_load(ori_noc_t *noc, const ori_noc_updown_t *tbl);
int ori_noc_updown_verify(ori_noc_t *noc, const ori_noc_updown_t *tbl);

/* One route-table entry. write: entry = {valid, port}; inject_parity stores it with inverted
 * parity (route-table parity error injection). read: raw node register value (entry, stored
 * parity, parity-error bit). */
int ori_noc_route_entry_write(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase,
                              uint32_t entry, int inject_parity);
int ori_noc_route_entry_read(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase,
                             uint32_t *raw);

/* ORI_NOC_OK when the endpoint table (ep_kind[r] for every router) has as many MIs and SIs
 * as CFG_EP reports, ORI_NOC_ECONFIG otherwise, ORI_NOC_EINVAL for an unknown kind. */
int ori_noc_check_endpoints(const ori_noc_t *noc, const uint8_t *ep_kind);

/* Bring-up steps 2 and 4 of the integration guide: ori_noc_init, then on ring and hybrid
 * fabrics compute the tables from the configuration registers and ep_kind, load and verify
 * them. ep_kind (when not null) is checked with ori_noc_check_endpoints first. tbl is caller
 * storage for the computed tables (may be null on a mesh). Address regions (step 3) are
 * programmed separately with ori_noc_set_region. */
int ori_noc_bringup(ori_noc_t *noc, void *hal_ctx, const uint8_t *ep_kind,
                    ori_noc_updown_t *tbl);

/* Text of an error code, for logs. */
const char *ori_noc_strerror(int err);

/* ---------------------------------------------------------------------------------------------
 * Topology helpers (ori_noc_topo.c), on the fabric description.
 * ------------------------------------------------------------------------------------------- */
/* Expected router count of the topology; 0 for an unknown topology. */
uint32_t ori_noc_topo_num_routers(const ori_noc_fabric_t *fabric);
/* Neighbour router through a port, -1 when the port has no router neighbour (Local: -1). */
int ori_noc_topo_neighbor(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port);
/* Port of the neighbour that faces back to this router, -1 without a neighbour. */
int ori_noc_topo_facing_port(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port);

#ifdef __cplusplus
}
#endif

#endif /* ORI_NOC_DRV_H */
