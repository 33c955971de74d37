/* ori_fake_regs.h: register-level fake of the fabric behind the driver's HAL, for the host
 * tests.
 *
 * A C model, written from the specifications and not from the RTL, of the global registers
 * (register specification, "Global registers", and the register map of the counter, quiesce
 * and timeout registers), of the node register window (register specification, "Node register
 * window": one access at 0x20000 + 0x1000 * node + offset, NODE_ERR and NODE_ERR_ADDR on a
 * failure, a failed read returns 0), of ERR_GROUP, and of the node registers that the stops
 * reach: the MI address regions (AXI network interface specification, "Address
 * decode"), the up-down route tables with their parity bit (router specification, "Node
 * registers"), the error-log node with its counters, capture and injection registers
 * (reliability specification, "Error log node", "Error injection": ERR_STATUS write-1-to-clear,
 * the counter-overflow flag) and the counter node. The interrupt status and ERR_GROUP are the
 * nodes' flags at once (the fake has no summary-chain delay). Tests raise events with
 * fake_err_event and fake_ni_event, set counter values directly, and can raise an event at a
 * node right after the driver read its ERR_STATUS (race_*), before the write-back.
 * With fake_set_link the configuration has the link layer (CFG_EP.link_retry) and every node
 * the link-layer log (reliability specification, "Link-layer log": LINK_STATUS
 * write-1-to-clear, LINK_FAILED, LINK_CAP, LINK_CLEAR, the counters and the injection
 * registers); fake_link_event and fake_link_perf raise its events.
 */
#ifndef ORI_FAKE_REGS_H
#define ORI_FAKE_REGS_H

#include <stdint.h>

#include "ori_noc_drv.h"

typedef struct {
  /* error-log node */
  int cap_valid;
  int overflow;
  int cnt_ovf; /* ERR_STATUS.counter overflow */
  int timeout_flag;
  uint32_t cap_kind;
  uint32_t cap_info;
  uint32_t cap_ni;
  uint16_t cnt[ORI_NOC_LOG_PORTS][ORI_NOC_ERR_KINDS];
  uint16_t ni_cnt[ORI_NOC_NI_EVT_KINDS];
  uint32_t inj[ORI_NOC_LOG_PORTS][6]; /* CTRL, HDR_MASK, PL_MASK0..3 */
  uint32_t inj_ctrl_reads[ORI_NOC_LOG_PORTS];
  unsigned err_clear_writes;
  unsigned status_clear_writes; /* ERR_STATUS write-1-to-clear writes */
  /* counter node */
  uint32_t port_cnt[ORI_NOC_NUM_PORTS][3]; /* busy, flits, stall */
  uint32_t gated;
  uint32_t ni_inj[ORI_NOC_NUM_CLASSES];
  uint32_t ni_ej[ORI_NOC_NUM_CLASSES];
  uint32_t mi[6]; /* RD_COUNT, RD_LAT_SUM, RD_LAT_MAX, WR_COUNT, WR_LAT_SUM, WR_LAT_MAX */
  uint32_t ni_status;
  uint32_t fenced_cnt;
  unsigned fence_clears;
  /* link-layer log */
  int link_cap_valid;
  int link_overflow;
  int link_cnt_ovf;
  int link_failed_flag;
  uint32_t link_cap;
  uint32_t link_failed; /* LINK_FAILED: bit p, the failed level of port p */
  uint16_t link_cnt[ORI_NOC_LOG_PORTS][ORI_NOC_LINK_CNT_KINDS];
  uint32_t link_inj[ORI_NOC_LOG_PORTS][3]; /* CTRL, FWD, BWD */
  uint32_t link_inj_ctrl_reads[ORI_NOC_LOG_PORTS];
  unsigned link_clear_writes;
  unsigned link_status_clear_writes;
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
  int link; /* the link layer with retry (CFG_EP.link_retry) and the link-layer logs */
  uint8_t ep[ORI_NOC_MAX_ROUTERS];
  uint8_t port_en[ORI_NOC_MAX_ROUTERS]; /* bit p: router port p present */
  uint32_t hdr_w;                       /* codeword widths */
  uint32_t pl_w;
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
  /* node register window */
  uint32_t node_err;      /* NODE_ERR: [0] node_err, [1] timeout, [2] unanswered */
  uint32_t node_err_addr; /* NODE_ERR_ADDR of the first failure while NODE_ERR read 0 */
  /* node registers */
  uint32_t region[ORI_NOC_MAX_ROUTERS][ORI_NOC_NUM_REGIONS][3];
  uint8_t tbl_entry[ORI_NOC_MAX_ROUTERS][ORI_NOC_MAX_ROUTERS][2];
  uint8_t tbl_par[ORI_NOC_MAX_ROUTERS][ORI_NOC_MAX_ROUTERS][2];
  fake_node_t node[ORI_NOC_MAX_ROUTERS];
  /* faults */
  int hang;                 /* every node access ends by the chain's time-out */
  uint32_t limit_stuck_low; /* these bits of every written limit read back as zero */
  /* race: after the next read of ERR_STATUS of race_node, an event of kind race_kind at log
   * port race_port (or, with race_kind 0, an NI timeout pulse) arrives before the driver's
   * write-back */
  int race_armed;
  uint32_t race_node;
  uint32_t race_port;
  uint32_t race_kind;
  unsigned races;
  /* use */
  unsigned violations;   /* node window accesses that the driver must never make */
  unsigned bad_register; /* access to an unmapped offset or a write to a read-only one */
  unsigned node_errs;    /* node accesses answered err */
  unsigned node_err_reads;   /* NODE_ERR reads */
  unsigned node_err_clears;  /* NODE_ERR write-1-to-clear writes */
  unsigned window_writes;
  unsigned window_reads;
  unsigned node_accesses;
  unsigned status_reads;     /* ERR_STATUS reads (every node) */
  unsigned group_reads;      /* ERR_GROUP reads */
  unsigned irq_status_reads;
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
/* Configuration with (on 1) or without the link layer. */
void fake_set_link(fake_t *f, int on);
/* A link event of link_err_e kind (1 ctrl .. 5 bwd, 6 fail) at log port 0..5 of node, with
 * its expected and received sequence numbers, as the link layer reports it. */
void fake_link_event(fake_t *f, uint32_t node, uint32_t port, uint32_t kind, uint32_t exp_seq,
                     uint32_t rcv_seq);
/* Sender counter events of log port `port`: retries and replayed flits; failed raises the
 * port's failed level (it stays until reset). */
void fake_link_perf(fake_t *f, uint32_t node, uint32_t port, uint32_t retries,
                    uint32_t replays, int failed);

#endif /* ORI_FAKE_REGS_H */
