/* ori_noc_drv.h: bring-up driver of the Oriole-NoC fabric.
 *
 * The driver reads the identification and configuration registers, reaches the node registers
 * (MI address regions, up-down route tables) through the node register window of the register
 * block (one APB transfer per node register), and computes, loads and verifies the up-down
 * tables of ring and hybrid
 * fabrics. Register names and offsets are those of ori_regs.h (generated from the SystemRDL
 * source); node register layouts are those of the router and AXI network interface
 * specifications. Integration guide, section "Driver", describes the API.
 *
 * Plain C11. No dynamic allocation; every wait on the hardware is a bounded poll loop. All
 * register access goes through the two HAL functions below, which the platform supplies.
 * Every function returns ORI_NOC_OK (0) or a negative ori_noc_err_e code.
 *
 * Reliability, counter, quiesce and timeout functions (ori_noc_rel.c) follow the reliability
 * specification ("Error log node", "Error injection", "Summary chain and interrupts") and the
 * register specification (counter node, quiesce and timeout registers); the driver document
 * describes them.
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
#define ORI_NOC_VERSION_MAJOR 2u     /* major version this driver supports */

#define ORI_NOC_MAX_ROUTERS 32u /* node field of the node window address is 5 bits */
#define ORI_NOC_NUM_PORTS 5u
#define ORI_NOC_NUM_PHASES 2u
#define ORI_NOC_NUM_REGIONS 16u
#define ORI_NOC_NODE_OFFSET_MAX 0xFFFu /* node register offsets are 12 bits */

/* Node register window (register specification, "Node register window"): node register
 * `offset` of router `node` is the register at this byte offset of the register block. One
 * access is one status-chain access; the transfer waits until the chain answers. The driver
 * checks at compile time that the generated header places NODE here. */
#define ORI_NOC_NODE_WINDOW_BASE 0x20000u
#define ORI_NOC_NODE_WINDOW_STRIDE 0x1000u
#define ORI_NOC_NODE_ADDR(node, offset) \
  (ORI_NOC_NODE_WINDOW_BASE + ORI_NOC_NODE_WINDOW_STRIDE * (uint32_t)(node) + (uint32_t)(offset))

/* NODE_ERR bits (write-1-to-clear) and NODE_ERR_ADDR fields. */
#define ORI_NOC_NODE_ERR_NODE 0x1u       /* a node or its stop answered err */
#define ORI_NOC_NODE_ERR_TIMEOUT 0x2u    /* no answer within the chain time-out */
#define ORI_NOC_NODE_ERR_UNANSWERED 0x4u /* no stop took the request */
#define ORI_NOC_NODE_ERR_STROBE 0x8u     /* a write with a byte strobe clear */
#define ORI_NOC_NODE_ERR_MASK 0xFu

/* Default bound of the poll loops of quiesce and injection waits, in reads of the polled
 * register. ori_noc_t.poll_limit may be changed after ori_noc_init. */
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
  ORI_NOC_TOPO_HYBRID = 2,
  ORI_NOC_TOPO_TORUS = 3 /* mesh_x by mesh_y with wraparound links, dateline VCs */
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

/* MI address region node registers: region i at 16 * i; +0 base, +4 limit (inclusive), both
 * 4 KiB page numbers (address bits 31:12), +8 {enable[31], dest[4:0]}. */
#define ORI_NOC_MI_REGION_STRIDE 16u
#define ORI_NOC_MI_PAGE_SHIFT 12u
#define ORI_NOC_MI_PAGE_MASK 0xFFFu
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
  ORI_NOC_EBUSY = -5,     /* no longer returned (the indirect chain window is gone) */
  ORI_NOC_ETIMEOUT = -6,  /* NODE_ERR.timeout: a node access got no answer within the
                             chain master's time-out */
  ORI_NOC_ECHAIN = -7,    /* NODE_ERR node_err, unanswered or strobe: a node access was
                             answered with PSLVERR */
  ORI_NOC_EOVERRUN = -8,  /* no longer returned (the indirect chain window is gone) */
  ORI_NOC_EVERIFY = -9,   /* a read-back differs from what was written */
  ORI_NOC_EPARITY = -10,  /* a route-table entry reads back with its parity-error bit set */
  ORI_NOC_ENOTABLE = -11, /* the fabric has no up-down tables (dimension-order mesh) */
  ORI_NOC_ESTATE = -12,   /* the context was not initialized by ori_noc_init */
  ORI_NOC_ENOTREADY = -13, /* a bounded wait ended before the hardware reached the state
                              (quiesce acknowledge, injection fire) */
  ORI_NOC_ESATURATED = -14, /* a counter read saturated (all ones): the derived value is not
                              valid */
  ORI_NOC_ENOLINK = -15    /* the fabric has no link layer (CFG_EP.link_retry reads 0) */
} ori_noc_err_e;

/* Fabric description, read from CFG_TOPO, CFG_WIDTH and CFG_EP. */
typedef struct {
  uint32_t topo;    /* ori_noc_topo_e */
  uint32_t routing; /* ori_noc_routing_e */
  uint32_t num_routers;
  uint32_t mesh_x; /* columns (mesh, hybrid, torus) */
  uint32_t mesh_y; /* rows (mesh, hybrid, torus) */
  uint32_t ring_size; /* ring routers (ring, hybrid) */
  uint32_t flit_data_w;
  uint32_t axi_data_w;
  uint32_t vc_depth;
  uint32_t num_ep;
  uint32_t num_mi;
  uint32_t num_si;
  uint32_t link_retry; /* link layer with retry on every link */
} ori_noc_fabric_t;

/* Driver context. Filled by ori_noc_init; the caller owns the storage. */
typedef struct {
  void *hal_ctx; /* passed to every HAL call */
  uint32_t id;
  uint32_t version;
  ori_noc_fabric_t fabric;
  uint32_t poll_limit; /* bound of the quiesce and injection poll loops, in reads */
  int initialized;
  /* Diagnostics of the last failed access or read-back (valid when a call failed). */
  uint32_t fail_node;
  uint32_t fail_offset;
  uint32_t fail_status; /* NODE_ERR at a failed node access, 0 for a read-back mismatch */
  uint32_t fail_addr;   /* NODE_ERR_ADDR at a failed node access (the first failure) */
  uint32_t fail_rdata;  /* read-back value of a mismatch */
  uint32_t stale_node_errs; /* nonzero NODE_ERR values found by ori_noc_init, and cleared */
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
 * nonzero NODE_ERR (counted in noc->stale_node_errs). */
int ori_noc_init(ori_noc_t *noc, void *hal_ctx);

/* One node register access through the window, then a NODE_ERR check (two HAL accesses):
 * node = router index, offset = node register byte offset (0x000-0x1FF MI, 0x200-0x3FF error
 * log, 0x400-0x7FF router, 0x800-0xBFF counter node, 0xC00-0xFFF link log), 4-byte aligned.
 * On a failure NODE_ERR is cleared, the diagnostics are set, ORI_NOC_ETIMEOUT or
 * ORI_NOC_ECHAIN is returned and a read gives 0. */
int ori_noc_node_read(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value);
int ori_noc_node_write(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value);
/* The one window access only (same argument checks; no NODE_ERR check; a failed read returns
 * 0). A sequence of raw accesses ends with one ori_noc_node_check. */
int ori_noc_node_read_raw(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value);
int ori_noc_node_write_raw(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value);
/* Read NODE_ERR; when nonzero read NODE_ERR_ADDR, clear NODE_ERR, fill the diagnostics and
 * return ORI_NOC_ETIMEOUT (timeout flag set) or ORI_NOC_ECHAIN. */
int ori_noc_node_check(ori_noc_t *noc);

/* Program MI address region `region` of the MI at router mi_router: base and limit (inclusive)
 * byte addresses at 4 KiB granularity (base 4 KiB aligned, limit the last byte of a page, else
 * ORI_NOC_EINVAL with no access), destination router, enable. The region is disabled first,
 * then the base and limit page numbers and {enable, dest} are written, then all three are read
 * back (ORI_NOC_EVERIFY on a difference). Call only while the MI is quiet. */
int ori_noc_set_region(ori_noc_t *noc, uint32_t mi_router, uint32_t region, uint32_t base,
                       uint32_t limit, uint32_t dest, int enable);
/* Read one region back as byte addresses (base: first byte of its first page, limit: last byte
 * of its last page); any output pointer may be null. */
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


/* =============================================================================================
 * Reliability, counters, quiesce and timeouts (ori_noc_rel.c)
 * ===========================================================================================*/

/* Error-log node registers (reliability specification, "Error log node"), node offsets. */
#define ORI_NOC_ERR_STATUS 0x200u
#define ORI_NOC_ERR_CLEAR 0x204u
#define ORI_NOC_ERR_CAP_KIND 0x208u
#define ORI_NOC_ERR_CAP_INFO 0x20Cu
#define ORI_NOC_ERR_CAP_NI 0x210u
#define ORI_NOC_ERR_CNT_BASE 0x220u /* + 32 * port + 4 * kind */
#define ORI_NOC_ERR_CNT_PORT_STRIDE 32u
#define ORI_NOC_NI_EVT_CNT_BASE 0x2E0u /* + 4 * k, k = 0 .. 7 */
#define ORI_NOC_NI_EVT_CNT1_BASE 0x3C0u /* + 4 * (k - 8), k = 8 .. 9 (the AXI5 events) */
#define ORI_NOC_NI_EVT_CNT0_KINDS 8u    /* counters in the first block */
/* Node offset of NI event counter k. */
#define ORI_NOC_NI_EVT_CNT_OFF(k)                      \
  ((k) < ORI_NOC_NI_EVT_CNT0_KINDS                     \
       ? ORI_NOC_NI_EVT_CNT_BASE + 4u * (k)            \
       : ORI_NOC_NI_EVT_CNT1_BASE + 4u * ((k) - ORI_NOC_NI_EVT_CNT0_KINDS))
#define ORI_NOC_INJ_BASE 0x300u        /* + 32 * port: CTRL, HDR_MASK, PL_MASK0..3 */
#define ORI_NOC_INJ_PORT_STRIDE 32u
#define ORI_NOC_INJ_CTRL 0x0u
#define ORI_NOC_INJ_HDR_MASK 0x4u
#define ORI_NOC_INJ_PL_MASK0 0x8u

/* ERR_STATUS bits (0..3 write-1-to-clear, 4 read-only), ERR_CLEAR bit, INJ_CTRL fields. */
#define ORI_NOC_ERR_STATUS_CAPTURED 0x1u
#define ORI_NOC_ERR_STATUS_OVERFLOW 0x2u
#define ORI_NOC_ERR_STATUS_CNT_OVERFLOW 0x4u /* a counter reached 0xFFFF or was there */
#define ORI_NOC_ERR_STATUS_TIMEOUT 0x8u
#define ORI_NOC_ERR_STATUS_LINK 0x10u        /* LINK_STATUS of the position is nonzero */
#define ORI_NOC_ERR_STATUS_W1C 0xFu          /* the bits a write of 1 clears */
#define ORI_NOC_ERR_CLEAR_COUNTERS 0x2u      /* ERR_CLEAR: every error and NI event counter */
/* ori_noc_errlog_clear `what`: every ERR_STATUS flag (0xF written), and the counters. */
#define ORI_NOC_ERR_CLEAR_FLAGS 0x1u
#define ORI_NOC_INJ_CTRL_ARM 0x1u
#define ORI_NOC_INJ_CTRL_EVERY 0x2u
#define ORI_NOC_INJ_CTRL_VC_BP 2u
#define ORI_NOC_INJ_CTRL_VC_BM 0xCu
#define ORI_NOC_INJ_CTRL_SITE 0x10u /* site 1: before the replay buffer */
/* ori_noc_inj_t site: the output link register (0, INJ_CTRL[4] clear) or before the replay
 * buffer (1: the flit as it leaves the VC buffer and stage-1 register toward the port's link
 * sender, an error that enters the link; reliability specification, "Error injection"). Without
 * the link layer both sites flip the flit entering the link register. */
#define ORI_NOC_INJ_SITE_LINK 0u
#define ORI_NOC_INJ_SITE_PRE 1u

/* Log ports: 0..4 router input ports (counters, capture) or output ports (injection), 5 the NI
 * flit port (ejection events, injection port). */
#define ORI_NOC_LOG_PORTS 6u
#define ORI_NOC_LOG_PORT_NI 5u
#define ORI_NOC_ERR_KINDS 6u    /* counter kinds: err_type_e values 1..6 */
#define ORI_NOC_NI_EVT_KINDS 10u /* ni_evt_t bits */
#define ORI_NOC_NUM_VCS 3u      /* VC 3 is accepted by the injection and matches no flit */
#define ORI_NOC_NUM_CLASSES 3u  /* 0 responses, 1 write data, 2 requests */
#define ORI_NOC_INJ_PL_WORDS 4u

/* err_type_e of ERR_CAP_KIND (and counter kind k = type - 1). */
typedef enum {
  ORI_NOC_ERR_NONE = 0,
  ORI_NOC_ERR_HDR_CORR = 1,
  ORI_NOC_ERR_HDR_UNCORR = 2,
  ORI_NOC_ERR_PL_CORR = 3,
  ORI_NOC_ERR_PL_UNCORR = 4,
  ORI_NOC_ERR_ROUTE = 5,
  ORI_NOC_ERR_VC_MISMATCH = 6,
  ORI_NOC_ERR_NI = 7 /* an NI event; ERR_CAP_NI holds its ni_evt_t bits */
} ori_noc_err_type_e;

/* ni_evt_t bit positions (NI_EVT_CNT index k). */
typedef enum {
  ORI_NOC_NI_EVT_DISCARD = 0,
  ORI_NOC_NI_EVT_POISON_RSP = 1,
  ORI_NOC_NI_EVT_DECERR = 2,
  ORI_NOC_NI_EVT_PROTO_ERR = 3,
  ORI_NOC_NI_EVT_LATE_DROP = 4,
  ORI_NOC_NI_EVT_TIMEOUT = 5,
  ORI_NOC_NI_EVT_LOST_RSP = 6,
  ORI_NOC_NI_EVT_SUB_TIMEOUT = 7,
  ORI_NOC_NI_EVT_DATA_CHK = 8, /* AXI5: a W beat (MI) or R beat (SI) failed its data check */
  ORI_NOC_NI_EVT_ADDR_CHK = 9  /* AXI5: a request (MI) failed its address check, SLVERR */
} ori_noc_ni_evt_e;

/* Counter node registers (register specification, counter node), node offsets. */
#define ORI_NOC_CNT_PORT_BASE 0x800u /* + 16 * port: BUSY, FLITS, STALL, (reads 0) */
#define ORI_NOC_CNT_PORT_STRIDE 16u
#define ORI_NOC_CNT_PORT_BUSY 0x0u
#define ORI_NOC_CNT_PORT_FLITS 0x4u
#define ORI_NOC_CNT_PORT_STALL 0x8u
#define ORI_NOC_CNT_GATED 0x850u
#define ORI_NOC_CNT_NI_INJ 0x860u /* + 4 * class */
#define ORI_NOC_CNT_NI_EJ 0x870u  /* + 4 * class */
#define ORI_NOC_CNT_MI_RD_COUNT 0x880u
#define ORI_NOC_CNT_MI_RD_LAT_SUM 0x884u
#define ORI_NOC_CNT_MI_RD_LAT_MAX 0x888u
#define ORI_NOC_CNT_MI_WR_COUNT 0x88Cu
#define ORI_NOC_CNT_MI_WR_LAT_SUM 0x890u
#define ORI_NOC_CNT_MI_WR_LAT_MAX 0x894u
#define ORI_NOC_NI_STATUS 0x8A0u
#define ORI_NOC_NI_FENCED_CNT 0x8A4u
#define ORI_NOC_NI_CTRL 0x8A8u
#define ORI_NOC_NI_STATUS_QUIESCE_REQ 0x1u
#define ORI_NOC_NI_STATUS_QUIESCE_ACK 0x2u
#define ORI_NOC_NI_STATUS_FENCED 0x4u
#define ORI_NOC_NI_CTRL_FENCE_CLEAR 0x1u
#define ORI_NOC_CNT_SATURATED 0xFFFFFFFFu

/* Link-layer log registers (reliability specification, "Link-layer log"), node offsets;
 * present only when CFG_EP.link_retry is set. */
#define ORI_NOC_LINK_STATUS 0xC00u
#define ORI_NOC_LINK_FAILED 0xC04u
#define ORI_NOC_LINK_CAP 0xC08u
#define ORI_NOC_LINK_CLEAR 0xC0Cu
#define ORI_NOC_LINK_CNT_BASE 0xC40u /* + 32 * port + 4 * kind */
#define ORI_NOC_LINK_CNT_PORT_STRIDE 32u
#define ORI_NOC_LINK_INJ_BASE 0xD00u /* + 16 * port: CTRL, FWD, BWD */
#define ORI_NOC_LINK_INJ_PORT_STRIDE 16u
#define ORI_NOC_LINK_INJ_CTRL 0x0u
#define ORI_NOC_LINK_INJ_FWD 0x4u
#define ORI_NOC_LINK_INJ_BWD 0x8u
/* LINK_STATUS bits (write-1-to-clear), LINK_CLEAR bit, LINK_INJ_CTRL bits, LINK_CAP fields. */
#define ORI_NOC_LINK_STATUS_CAPTURED 0x1u
#define ORI_NOC_LINK_STATUS_OVERFLOW 0x2u
#define ORI_NOC_LINK_STATUS_CNT_OVERFLOW 0x4u
#define ORI_NOC_LINK_STATUS_FAILED 0x8u
#define ORI_NOC_LINK_STATUS_W1C 0xFu
#define ORI_NOC_LINK_CLEAR_COUNTERS 0x1u
#define ORI_NOC_LINK_INJ_FWD_ARM 0x1u
#define ORI_NOC_LINK_INJ_FWD_EVERY 0x2u
#define ORI_NOC_LINK_INJ_BWD_ARM 0x4u
#define ORI_NOC_LINK_INJ_BWD_EVERY 0x8u
#define ORI_NOC_LINK_CNT_KINDS 7u

/* Link counter kinds (LINK_CNT word k). */
typedef enum {
  ORI_NOC_LINK_CNT_CTRL = 0,   /* receiver: control-word check failed */
  ORI_NOC_LINK_CNT_SEQ = 1,    /* receiver: sequence error */
  ORI_NOC_LINK_CNT_HDR = 2,    /* receiver: uncorrectable header */
  ORI_NOC_LINK_CNT_PL = 3,     /* receiver: uncorrectable payload */
  ORI_NOC_LINK_CNT_BWD = 4,    /* sender: backward-word check failed */
  ORI_NOC_LINK_CNT_RETRY = 5,  /* sender: replays started */
  ORI_NOC_LINK_CNT_REPLAY = 6  /* sender: flits sent again */
} ori_noc_link_cnt_e;

/* link_err_e of LINK_CAP.kind. */
typedef enum {
  ORI_NOC_LINK_ERR_NONE = 0,
  ORI_NOC_LINK_ERR_CTRL = 1,
  ORI_NOC_LINK_ERR_SEQ = 2,
  ORI_NOC_LINK_ERR_HDR = 3,
  ORI_NOC_LINK_ERR_PL = 4,
  ORI_NOC_LINK_ERR_BWD = 5,
  ORI_NOC_LINK_ERR_FAIL = 6
} ori_noc_link_err_e;

/* One position's link-layer log. */
typedef struct {
  uint32_t status; /* LINK_STATUS as read, before the clear */
  uint32_t failed_raw; /* LINK_FAILED */
  uint32_t cap_raw;    /* LINK_CAP (0 when nothing was captured) */
  uint8_t captured;
  uint8_t overflow;
  uint8_t cnt_overflow;
  uint8_t failed;   /* LINK_STATUS.failed */
  uint8_t kind;     /* ori_noc_link_err_e */
  uint8_t port;     /* log port 0..5 */
  uint8_t exp_seq;  /* expected sequence number (sender events: replay start) */
  uint8_t rcv_seq;  /* received sequence number */
  uint8_t has_counts;
  uint16_t cnt[ORI_NOC_LOG_PORTS][ORI_NOC_LINK_CNT_KINDS];
} ori_noc_link_rec_t;

/* IRQ_STATUS / IRQ_ENABLE / IRQ_TEST bits, CTRL bits, CNT_CTRL bits. */
#define ORI_NOC_IRQ_ERROR 0x1u
#define ORI_NOC_IRQ_TIMEOUT 0x2u
#define ORI_NOC_CTRL_CLKGATE_EN 0x1u
#define ORI_NOC_CTRL_ERR_REPORT_EN 0x2u
#define ORI_NOC_CNT_CTRL_ENABLE 0x1u
#define ORI_NOC_CNT_CTRL_FREEZE 0x2u
#define ORI_NOC_CNT_CTRL_CLEAR 0x4u

/* One node's error log as read by the service routine or ori_noc_errlog_read. The decoded
 * capture fields are zero when status has no capture (the registers read zero then). */
typedef struct {
  uint32_t node;   /* router index */
  uint32_t status; /* ERR_STATUS as read, before the clear */
  uint32_t cap_kind_raw;
  uint32_t cap_info_raw;
  uint32_t cap_ni_raw;
  uint8_t captured;     /* ERR_STATUS[0] */
  uint8_t overflow;     /* ERR_STATUS[1] */
  uint8_t cnt_overflow; /* ERR_STATUS[2] */
  uint8_t timeout;      /* ERR_STATUS[3] */
  uint8_t has_link;     /* ERR_STATUS[4] was set and the link log was read into link */
  uint8_t kind;      /* ori_noc_err_type_e */
  uint8_t port;      /* log port 0..5 */
  uint8_t vc;
  uint8_t syndrome;
  uint8_t src;
  uint8_t dst;
  uint16_t ni_evt;     /* ni_evt_t bits of a kind-7 capture (ERR_CAP_NI[9:0]) */
  uint8_t has_counts;  /* cnt and ni_cnt were read (ORI_NOC_LOG_COUNTERS) */
  uint16_t cnt[ORI_NOC_LOG_PORTS][ORI_NOC_ERR_KINDS]; /* ERR_CNT[port][kind] */
  uint16_t ni_cnt[ORI_NOC_NI_EVT_KINDS];              /* NI_EVT_CNT[k] */
  ori_noc_link_rec_t link; /* valid when has_link is set */
} ori_noc_err_rec_t;

/* Flags of ori_noc_irq_service and ori_noc_errlog_read. */
#define ORI_NOC_LOG_COUNTERS 0x1u       /* also read every counter of the node */
#define ORI_NOC_LOG_CLEAR_COUNTERS 0x2u /* also clear the counters (ERR_CLEAR[1]) */
#define ORI_NOC_LOG_ALL_NODES 0x4u      /* service: visit every node, even when IRQ_STATUS is 0
                                          and whatever ERR_GROUP says; a record is made for
                                          every node whose ERR_STATUS is nonzero */
#define ORI_NOC_LOG_NO_CLEAR 0x8u       /* errlog_read / service: read only, clear nothing */

/* Walks of one service call at most (each: ERR_GROUP, the flagged nodes, IRQ_STATUS). */
#define ORI_NOC_IRQ_PASSES 4u

/* Result of one service call. */
typedef struct {
  uint32_t irq_status;       /* IRQ_STATUS read at entry */
  uint32_t irq_status_after; /* IRQ_STATUS read after the last walk (0 when none was made) */
  uint32_t group;            /* ERR_GROUP read by the first walk */
  uint32_t num_recs;         /* records written to the caller's array */
  uint32_t pending;          /* flagged nodes left untouched (uncleared) for lack of room:
                                call again */
  uint32_t nodes_read;       /* ERR_STATUS reads made */
  uint32_t passes;           /* walks made */
  /* Link-layer accounting of the records written (fabrics with the link layer only): */
  uint32_t link_recs;        /* records whose node flagged its link log (has_link) */
  uint32_t link_captures;    /* of those, records with a first link error captured */
  uint32_t link_failed;      /* bit r: node r's LINK_STATUS.failed was read set */
} ori_noc_irq_result_t;

/* Interrupt service (driver document, "Interrupt service and error logs"): read IRQ_STATUS;
 * when it flags an error or a timeout (or with ORI_NOC_LOG_ALL_NODES) read ERR_GROUP and
 * visit only the flagged nodes: read ERR_STATUS, the capture (when held), with
 * ORI_NOC_LOG_COUNTERS the counters, the link log when ERR_STATUS.link is set; then write the
 * LINK_STATUS and ERR_STATUS values read back (write-1-to-clear: exactly the bits read), with
 * ORI_NOC_LOG_CLEAR_COUNTERS also ERR_CLEAR[1] (and LINK_CLEAR), and store a record in
 * recs[0 .. max_recs-1]. Then read IRQ_STATUS again and walk again while it is set, at most
 * ORI_NOC_IRQ_PASSES walks. A flagged node found when the array is full is counted in
 * res->pending and not cleared, so the interrupt stays raised and the next call takes it.
 * IRQ_ENABLE and IRQ_TEST are not touched. recs may be null only with max_recs 0. */
int ori_noc_irq_service(ori_noc_t *noc, uint32_t flags, ori_noc_err_rec_t *recs,
                        uint32_t max_recs, ori_noc_irq_result_t *res);

/* IRQ_STATUS, IRQ_ENABLE (mask of ORI_NOC_IRQ_*), IRQ_TEST (forces the interrupt lines),
 * ERR_GROUP (bit r: ERR_STATUS of router r is nonzero). */
int ori_noc_irq_status(ori_noc_t *noc, uint32_t *status);
int ori_noc_err_group(ori_noc_t *noc, uint32_t *group);
int ori_noc_irq_enable(ori_noc_t *noc, uint32_t mask);
int ori_noc_irq_test(ori_noc_t *noc, uint32_t mask);

/* CTRL: clock-gate enable and error-report enable (ORI_NOC_CTRL_*); written and read back. */
int ori_noc_ctrl_set(ori_noc_t *noc, uint32_t ctrl);
int ori_noc_ctrl_get(ori_noc_t *noc, uint32_t *ctrl);

/* Read one node's error log into rec (flags: ORI_NOC_LOG_COUNTERS), as a service visit; then,
 * unless ORI_NOC_LOG_NO_CLEAR, clear exactly the ERR_STATUS (and LINK_STATUS) bits read (and
 * with ORI_NOC_LOG_CLEAR_COUNTERS the counters). */
int ori_noc_errlog_read(ori_noc_t *noc, uint32_t node, uint32_t flags, ori_noc_err_rec_t *rec);
/* Clear one node: what = ORI_NOC_ERR_CLEAR_FLAGS (write 0xF to ERR_STATUS, every flag, read
 * or not) | ORI_NOC_ERR_CLEAR_COUNTERS (ERR_CLEAR[1]). */
int ori_noc_errlog_clear(ori_noc_t *noc, uint32_t node, uint32_t what);
/* One error counter (log port 0..5, kind 0..5 = err_type_e - 1) and one NI event counter. */
int ori_noc_err_count(ori_noc_t *noc, uint32_t node, uint32_t port, uint32_t kind,
                      uint32_t *count);
int ori_noc_ni_evt_count(ori_noc_t *noc, uint32_t node, uint32_t evt, uint32_t *count);

/* Error injection at router output port or NI injection port `port` (0..4 output port, 5 NI)
 * of router `router`: flip hdr_mask of the header codeword and pl_mask of the payload codeword
 * (bit i of the codeword = bit i % 32 of word i / 32) of the next flit (every = 0) or of every
 * flit (every = 1) of VC vc, at site `site` (ORI_NOC_INJ_SITE_LINK 0, the output link register;
 * ORI_NOC_INJ_SITE_PRE 1, before the replay buffer). Codeword bit i < k is data bit i, bit
 * k + j check bit j (flit and link specification, "SECDED code"). A zeroed struct selects
 * site 0. */
typedef struct {
  uint32_t port;
  uint32_t vc; /* 0..3; 3 matches no flit */
  uint32_t every;
  uint32_t hdr_mask;
  uint32_t pl_mask[ORI_NOC_INJ_PL_WORDS];
  uint32_t site; /* 0 link register, 1 before the replay buffer */
} ori_noc_inj_t;

/* Widths of the header and payload codewords of the fabric (from the router count and
 * CFG_WIDTH's flit payload bits): 19 and 72 on the edge fabric, 16 and 39 on the hub. */
int ori_noc_codeword_widths(const ori_noc_fabric_t *fabric, uint32_t *hdr_w, uint32_t *pl_w);
/* Arm: disarm first (INJ_CTRL 0), write the five masks, read the masks back (ORI_NOC_EVERIFY),
 * then INJ_CTRL {site, vc, every, arm}. ORI_NOC_EINVAL for a mask bit beyond the fabric's
 * codeword width, a port beyond 5, a VC beyond 3, every or site beyond 1. */
int ori_noc_inject_arm(ori_noc_t *noc, uint32_t router, const ori_noc_inj_t *inj);
/* INJ_CTRL 0 (masks kept). */
int ori_noc_inject_disarm(ori_noc_t *noc, uint32_t router, uint32_t port);
/* INJ_CTRL as read (arm clears itself after a once-injection fired). */
int ori_noc_inject_ctrl(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t *ctrl);
/* Poll INJ_CTRL until arm reads 0, at most polls reads (0: noc->poll_limit); *ctrl gets the
 * last value (may be null). ORI_NOC_ENOTREADY when still armed. */
int ori_noc_inject_wait_fired(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t polls,
                              uint32_t *ctrl);
/* Route-table parity flip: read entry (dst, phase) of router and write it back unchanged with
 * inverted parity. ORI_NOC_ENOTABLE on a dimension-order fabric. */
int ori_noc_inject_route_parity(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase);

/* Link layer (driver document, "Link layer"). Every function returns ORI_NOC_ENOLINK when
 * CFG_EP.link_retry reads 0, ORI_NOC_EINVAL for a log port beyond 5. */
#define ORI_NOC_LINK_INJ_OFF 0u
#define ORI_NOC_LINK_INJ_ONCE 1u
#define ORI_NOC_LINK_INJ_EVERY 2u

typedef struct {
  uint32_t port;     /* log port 0..5: router output/input port p, 5 the NI flit port */
  uint32_t fwd_mode; /* ORI_NOC_LINK_INJ_*: forward control word at output port `port` */
  uint32_t fwd_mask;
  uint32_t bwd_mode; /* ORI_NOC_LINK_INJ_*: backward word sent by input port `port` */
  uint32_t bwd_mask;
} ori_noc_link_inj_t;

typedef struct {
  uint32_t ctrl;
  uint32_t seq;
  uint32_t hdr;
  uint32_t pl;
  uint32_t bwd;
  uint32_t retry;  /* replays started by the sender of output port `port` */
  uint32_t replay; /* flits that sender sent again */
  uint32_t failed; /* LINK_FAILED bit of the port: that sender reports its link failed */
} ori_noc_link_cnt_t;

/* Link-word layout of a fabric (link specification, "Link words"): one valid bit per physical
 * VC (3, or 6 on the torus), 3-bit sequence numbers, cumulative credit counts of
 * clog2(vc_depth + 1) bits (the driver reads no NI buffer depth; the link width takes the
 * larger of the two depths, so this holds where clog2 of both plus one agree: the NI depth is
 * at most the VC depth on the mesh and the hub, and on the torus 4 and 6 both give 3 bits). */
#define ORI_NOC_LINK_SEQ_W 3u
typedef struct {
  uint32_t num_vc;
  uint32_t seq_w;
  uint32_t cred_w;     /* bits of one cumulative credit count */
  uint32_t fwd_data_w; /* forward control word {pre_pl, pre_hdr, gen, seq, valid} */
  uint32_t fwd_w;      /* forward control codeword, check bits included (14 on both) */
  uint32_t bwd_data_w; /* backward word {gen, nack, seq, cum[vc]} */
  uint32_t bwd_w;      /* backward codeword, check bits included (20 on both) */
} ori_noc_link_layout_t;
int ori_noc_link_layout(const ori_noc_fabric_t *fabric, ori_noc_link_layout_t *layout);

/* Fields of the two link codewords, for the injection masks of ori_noc_link_inj_t. */
typedef enum {
  ORI_NOC_LINK_FWD_VALID = 0, /* forward: valid bit of VC `vc` (bits: 1) */
  ORI_NOC_LINK_FWD_SEQ = 1,   /* forward: sequence number */
  ORI_NOC_LINK_FWD_GEN = 2,   /* forward: replay generation */
  ORI_NOC_LINK_FWD_CHK = 3,   /* forward: check bits */
  ORI_NOC_LINK_BWD_CREDIT = 4, /* backward: cumulative credit count of VC `vc` */
  ORI_NOC_LINK_BWD_ACK = 5,   /* backward: expected sequence number (acknowledges the flits
                                 before it; with nack set it also names the replay start) */
  ORI_NOC_LINK_BWD_NACK = 6,  /* backward: NACK bit */
  ORI_NOC_LINK_BWD_GEN = 7,   /* backward: replay generation */
  ORI_NOC_LINK_BWD_CHK = 8,   /* backward: check bits */
  ORI_NOC_LINK_FWD_PRE_HDR = 9, /* forward: header mark of an error that entered the link */
  ORI_NOC_LINK_FWD_PRE_PL = 10  /* forward: payload mark of an error that entered the link */
} ori_noc_link_field_e;

/* Mask bits of field `field` (VC `vc` for VALID and CREDIT, else 0): bit i of `bits` is bit i
 * of the field, placed at its codeword position in *mask (FWD fields: a fwd_mask, BWD fields:
 * a bwd_mask; OR several together). ORI_NOC_EINVAL for a bit beyond the field, a VC beyond 2
 * or an unknown field. Needs no register access. */
int ori_noc_link_field_mask(const ori_noc_fabric_t *fabric, uint32_t field, uint32_t vc,
                            uint32_t bits, uint32_t *mask);

/* Arm: LINK_INJ_CTRL 0, both masks, read-back of the masks (ORI_NOC_EVERIFY), then
 * LINK_INJ_CTRL with each side's arm (and every bit). */
int ori_noc_link_inject_arm(ori_noc_t *noc, uint32_t router, const ori_noc_link_inj_t *inj);
/* LINK_INJ_CTRL 0 (masks kept). */
int ori_noc_link_inject_disarm(ori_noc_t *noc, uint32_t router, uint32_t port);
/* LINK_INJ_CTRL as read (a once-injection's arm clears itself when it fired). */
int ori_noc_link_inject_ctrl(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t *ctrl);
/* Poll LINK_INJ_CTRL until both arm bits read 0, at most polls reads (0: noc->poll_limit);
 * ORI_NOC_ENOTREADY when still armed; *ctrl (may be null) gets the last value. */
int ori_noc_link_inject_wait_fired(ori_noc_t *noc, uint32_t router, uint32_t port,
                                   uint32_t polls, uint32_t *ctrl);
/* Read the link log of router into rec (flags: ORI_NOC_LOG_COUNTERS); unless
 * ORI_NOC_LOG_NO_CLEAR write the LINK_STATUS value back (clears exactly the bits read), with
 * ORI_NOC_LOG_CLEAR_COUNTERS also LINK_CLEAR[0]. */
int ori_noc_link_log_read(ori_noc_t *noc, uint32_t router, uint32_t flags,
                          ori_noc_link_rec_t *rec);
/* One link counter (kind ori_noc_link_cnt_e), and the seven of a port with its failed bit
 * (eight raw reads, one NODE_ERR check). */
int ori_noc_link_count(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t kind,
                       uint32_t *count);
int ori_noc_link_port_counts(ori_noc_t *noc, uint32_t router, uint32_t port,
                             ori_noc_link_cnt_t *c);
/* LINK_FAILED of router: bit p, the sender of log port p reports its link failed. */
int ori_noc_link_failed(ori_noc_t *noc, uint32_t router, uint32_t *failed);
/* LINK_STATUS of router as read, nothing cleared. */
int ori_noc_link_status(ori_noc_t *noc, uint32_t router, uint32_t *status);

/* Counters (CNT_CTRL and the counter node). enable and freeze are read-modify-write of their
 * CNT_CTRL bit; clear writes the clear pulse with the other bits unchanged. */
int ori_noc_cnt_enable(ori_noc_t *noc, int enable);
int ori_noc_cnt_freeze(ori_noc_t *noc, int freeze);
int ori_noc_cnt_clear(ori_noc_t *noc);
int ori_noc_cnt_ctrl(ori_noc_t *noc, uint32_t *ctrl);

typedef struct {
  uint32_t busy;
  uint32_t flits;
  uint32_t stalls;
} ori_noc_port_cnt_t;

typedef struct {
  uint32_t inj[ORI_NOC_NUM_CLASSES]; /* flits injected per class (0 rsp, 1 wdata, 2 req) */
  uint32_t ej[ORI_NOC_NUM_CLASSES];  /* flits ejected per class */
} ori_noc_ni_cnt_t;

typedef struct {
  uint32_t rd_count;
  uint32_t rd_lat_sum;
  uint32_t rd_lat_max;
  uint32_t wr_count;
  uint32_t wr_lat_sum;
  uint32_t wr_lat_max;
} ori_noc_mi_cnt_t;

/* Output port 0..4 of a router: busy cycles, flits, credit-stall cycles. */
int ori_noc_cnt_port(ori_noc_t *noc, uint32_t router, uint32_t port, ori_noc_port_cnt_t *c);
int ori_noc_cnt_gated(ori_noc_t *noc, uint32_t router, uint32_t *cycles);
int ori_noc_cnt_ni(ori_noc_t *noc, uint32_t router, ori_noc_ni_cnt_t *c);
int ori_noc_cnt_mi(ori_noc_t *noc, uint32_t router, ori_noc_mi_cnt_t *c);
/* Average read and write latency in NoC cycles, rounded down (0 with no completion);
 * ORI_NOC_ESATURATED when a sum or count read saturated (the averages are then 0). Either
 * output may be null. No register access. */
int ori_noc_mi_avg_latency(const ori_noc_mi_cnt_t *c, uint32_t *rd_avg, uint32_t *wr_avg);

/* Quiesce by register, per endpoint index (the number of routers below the endpoint's router
 * that have an endpoint). request sets the mask's bits of QUIESCE_REQ, release clears them
 * (read-modify-write). wait polls QUIESCE_ACK until every bit of mask is set (wait_release:
 * clear), at most polls reads (0: noc->poll_limit); *ack gets the last value (may be null);
 * ORI_NOC_ENOTREADY when the bound is reached. */
int ori_noc_quiesce_request(ori_noc_t *noc, uint32_t ep_mask);
int ori_noc_quiesce_release(ori_noc_t *noc, uint32_t ep_mask);
int ori_noc_quiesce_wait(ori_noc_t *noc, uint32_t ep_mask, uint32_t polls, uint32_t *ack);
int ori_noc_quiesce_wait_release(ori_noc_t *noc, uint32_t ep_mask, uint32_t polls,
                                 uint32_t *ack);
int ori_noc_quiesce_ack(ori_noc_t *noc, uint32_t *ack);
/* Endpoint index of router in an endpoint table (ep_kind[r], ori_noc_ep_e); -1 when the router
 * has no endpoint or an argument is out of range. No register access. */
int ori_noc_ep_index(const ori_noc_t *noc, const uint8_t *ep_kind, uint32_t router);
/* NI_STATUS (ORI_NOC_NI_STATUS_*) and NI_FENCED_CNT of the NI at router; either may be null. */
int ori_noc_ni_status(ori_noc_t *noc, uint32_t router, uint32_t *status, uint32_t *fenced_cnt);
/* NI_CTRL fence clear of the SI at router (after its endpoint was reset). */
int ori_noc_si_fence_clear(ori_noc_t *noc, uint32_t router);

/* Timeouts: TIMEOUT_LIMIT (MI, ticks, 0 off), TIMEOUT_PRESCALE (NoC cycles per tick minus one),
 * SI_TIMEOUT_LIMIT (SI, ticks, 0 off); each 16 bits (ORI_NOC_EINVAL beyond), written and read
 * back (ORI_NOC_EVERIFY). get: any pointer may be null. */
int ori_noc_timeout_set(ori_noc_t *noc, uint32_t mi_limit, uint32_t prescale,
                        uint32_t si_limit);
int ori_noc_timeout_get(ori_noc_t *noc, uint32_t *mi_limit, uint32_t *prescale,
                        uint32_t *si_limit);

/* ---------------------------------------------------------------------------------------------
 * Topology helpers (ori_noc_topo.c), on the fabric description.
 * ------------------------------------------------------------------------------------------- */
/* Expected router count of the topology; 0 for an unknown topology. */
uint32_t ori_noc_topo_num_routers(const ori_noc_fabric_t *fabric);
/* Neighbour router through a port, -1 when the port has no router neighbour (Local: -1). */
int ori_noc_topo_neighbor(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port);
/* Port of the neighbour that faces back to this router, -1 without a neighbour. */
int ori_noc_topo_facing_port(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t port);
/* Output port of a head flit at router `router` for destination `dst` on a dimension-order
 * fabric (mesh or torus; router specification, "Route computation" and "Torus route
 * computation": XY or YX, on the torus minimal per dimension with ties to the positive
 * direction); ORI_NOC_PORT_LOCAL when router == dst; negative for an up-down fabric or a
 * router or destination out of range. */
int ori_noc_topo_dor_port(const ori_noc_fabric_t *fabric, uint32_t router, uint32_t dst);

#ifdef __cplusplus
}
#endif

#endif /* ORI_NOC_DRV_H */
