/* ori_fake_regs.h: register-level fake of the fabric behind the driver's HAL, for the host
 * tests.
 *
 * A C model, written from the specifications and not from the RTL, of the global registers
 * (register specification, "Global registers", and the register map of the counter, quiesce
 * and timeout registers), of the status-chain window, and of the node registers that the
 * stops reach: the MI address regions (AXI network interface specification, "Address
 * decode"), the up-down route tables with their parity bit (router specification, "Node
 * registers"), the error-log node with its counters, capture and injection registers
 * (reliability specification, "Error log node", "Error injection") and the counter node. The
 * interrupt status is the OR of the nodes' flags (the fake has no summary-chain delay). It
 * counts every use of the chain window that the protocol forbids. Tests raise events with
 * fake_err_event and fake_ni_event and set counter values directly.
 */
#ifndef ORI_FAKE_REGS_H
#define ORI_FAKE_REGS_H

#include <stdint.h>

#include "ori_noc_drv.h"

typedef struct {
  /* error-log node */
  int cap_valid;
  int overflow;
  int timeout_flag;
  uint32_t cap_kind;
  uint32_t cap_info;
  uint32_t cap_ni;
  uint16_t cnt[ORI_NOC_LOG_PORTS][ORI_NOC_ERR_KINDS];
  uint16_t ni_cnt[ORI_NOC_NI_EVT_KINDS];
  uint32_t inj[ORI_NOC_LOG_PORTS][6]; /* CTRL, HDR_MASK, PL_MASK0..3 */
  uint32_t inj_ctrl_reads[ORI_NOC_LOG_PORTS];
  unsigned err_clear_writes;
  /* counter node */
  uint32_t port_cnt[ORI_NOC_NUM_PORTS][3]; /* busy, flits, stall */
  uint32_t gated;
  uint32_t ni_inj[ORI_NOC_NUM_CLASSES];
  uint32_t ni_ej[ORI_NOC_NUM_CLASSES];
  uint32_t mi[6]; /* RD_COUNT, RD_LAT_SUM, RD_LAT_MAX, WR_COUNT, WR_LAT_SUM, WR_LAT_MAX */
  uint32_t ni_status;
  uint32_t fenced_cnt;
  unsigned fence_clears;
} fake_node_t;

typedef struct {
  /* configuration */
  uint32_t id;
  uint32_t version;
  uint32_t cfg_topo;
  uint32_t cfg_width;
  uint32_t cfg_ep;
  uint32_t num_routers;
  int updown;
  int hub;
  uint8_t ep[ORI_NOC_MAX_ROUTERS];
  uint8_t port_en[ORI_NOC_MAX_ROUTERS]; /* bit p: router port p present */
  uint32_t hdr_w;                       /* codeword widths */
  uint32_t pl_w;
  uint32_t latency; /* CHAIN_STATUS reads that still see busy after a go */
  /* global registers */
  uint32_t ctrl;
  uint32_t timeout_limit;
  uint32_t prescale;
  uint32_t si_timeout_limit;
  uint32_t irq_enable;
  uint32_t irq_test;
  uint32_t cnt_ctrl; /* enable, freeze (clear reads 0) */
  unsigned cnt_clears;
  uint32_t quiesce_req;
  uint32_t quiesce_ack;
  uint32_t ack_countdown[32];
  uint32_t ack_latency;    /* QUIESCE_ACK reads until an acknowledge follows its request */
  uint32_t ack_stuck_mask; /* endpoints that never acknowledge */
  uint32_t inj_fire_reads; /* INJ_CTRL reads after which an armed once-injection fires */
  uint32_t chain_addr;
  uint32_t chain_wdata;
  int busy;
  int done;
  int err;
  int overrun;
  uint32_t rdata;
  /* access in flight */
  uint32_t acc_addr;
  uint32_t acc_wdata;
  int acc_write;
  uint32_t countdown;
  /* node registers */
  uint32_t region[ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_REGIONS][3];
  uint8_t tbl_entry[ORI_NOC_MAX_ROUTERS][ORI_NOC_MAX_ROUTERS][2];
  uint8_t tbl_par[ORI_NOC_MAX_ROUTERS][ORI_NOC_MAX_ROUTERS][2];
  fake_node_t node[ORI_NOC_MAX_ROUTERS];
  /* faults */
  int hang;                 /* an access never completes */
  int overrun_in_access;    /* a foreign go arrives while the next access is busy */
  uint32_t limit_stuck_low; /* these bits of every written limit read back as zero */
  /* protocol use */
  unsigned violations;   /* chain window written or go while busy, RDATA read too early */
  unsigned bad_register; /* access to an unmapped offset or a write to a read-only one */
  unsigned node_errs;    /* node accesses answered err */
  unsigned status_reads;
  unsigned chain_writes;
  unsigned chain_reads;
  unsigned node_accesses;
  unsigned clears;
  int first_ctrl_write_enable; /* enable bit of the first region control write, -1: none */
} fake_t;

/* hub 1: sensor hub (hybrid, 8 routers); 0: edge compute (4x4 mesh XY). */
void fake_init(fake_t *f, int hub);
/* An error event of err_type_e kind (1..6) at log port 0..5 of node, as the unit reports it. */
void fake_err_event(fake_t *f, uint32_t node, uint32_t port, uint32_t kind, uint32_t vc,
                    uint32_t syndrome, uint32_t src, uint32_t dst);
/* NI event pulses (ni_evt_t bits) at node. */
void fake_ni_event(fake_t *f, uint32_t node, uint32_t bits);
uint32_t fake_parity4(uint32_t v);

#endif /* ORI_FAKE_REGS_H */
