/* ori_fake_regs.c: register-level fake of the fabric for the driver's host tests (see
 * ori_fake_regs.h). Every rule below is a sentence of a specification, cited by section. */
#include "ori_fake_regs.h"

#include <stddef.h>
#include <string.h>

#include "ori_regs.h"

#define OFF(reg) ((uint32_t)offsetof(ori_regs_t, reg))
#define OFF_SI_TIMEOUT_LIMIT OFF(SI_TIMEOUT_LIMIT)
#define OFF_CNT_CTRL OFF(CNT_CTRL)
#define OFF_QUIESCE_REQ OFF(QUIESCE_REQ)
#define OFF_QUIESCE_ACK OFF(QUIESCE_ACK)

#define FAKE_PAGE_MASK 0xFFFFFu /* 32-bit addresses: 20-bit page numbers */
#define FAKE_WINDOW_BASE 0x20000u /* node register window, 0x20000 - 0x3FFFF */
#define FAKE_WINDOW_END 0x40000u
#define NI_EVT_DECERR 0x04u
#define NI_EVT_PROTO_ERR 0x08u
#define NI_EVT_TIMEOUT 0x20u
#define NI_EVT_SUB_TIMEOUT 0x80u

uint32_t fake_parity4(uint32_t v)
{
  v &= 0xFu;
  return ((v >> 3) ^ (v >> 2) ^ (v >> 1) ^ v) & 1u;
}

/* Present router ports, L N E S W, of the sensor hub (model specification, phase labels). */
static const char *const kHubPorts[8] = {
    "--xxx", "x-x-x", "x-x-x", "x-x-x", "-xx-x", "xx--x", "x-xx-", "x--xx",
};

void fake_init(fake_t *f, int hub)
{
  uint32_t r;
  uint32_t p;
  memset(f, 0, sizeof(*f));
  f->id = 0x4F52494Eu;
  f->version = 0x00020000u;
  f->ctrl = 0x3u;
  f->timeout_limit = 1024;
  f->prescale = 63;
  f->si_timeout_limit = 512;
  f->cnt_ctrl = ORI_NOC_CNT_CTRL_ENABLE;
  f->ack_latency = 3;
  f->inj_fire_reads = 2;
  f->first_ctrl_write_enable = -1;
  f->hub = hub;
  if (hub) {
    /* Sensor hub: hybrid, up-down, 8 routers, 2x2 mesh, ring 4, 32/32 bits, depth 4. */
    f->cfg_topo = 2u | (2u << 2) | (8u << 8) | (2u << 16) | (2u << 24);
    f->cfg_width = 32u | (32u << 8) | (4u << 16) | (4u << 24);
    f->cfg_ep = 6u | (3u << 8) | (3u << 16);
    f->num_routers = 8;
    f->updown = 1;
    f->hdr_w = 16;
    f->pl_w = 39;
    f->ep[1] = ORI_NOC_EP_MI_AXI4;
    f->ep[2] = ORI_NOC_EP_MI_AXI4;
    f->ep[3] = ORI_NOC_EP_SI_AXI4_LITE;
    f->ep[5] = ORI_NOC_EP_MI_AXI4_LITE;
    f->ep[6] = ORI_NOC_EP_SI_AXI4;
    f->ep[7] = ORI_NOC_EP_SI_AXI4;
    for (r = 0; r < 8; r++) {
      for (p = 0; p < ORI_NOC_NUM_PORTS; p++) {
        if (kHubPorts[r][p] == 'x') f->port_en[r] |= (uint8_t)(1u << p);
      }
    }
  } else {
    /* Edge compute: 4x4 mesh, XY, 64/64 bits, depth 6. */
    f->cfg_topo = 0u | (0u << 2) | (16u << 8) | (4u << 16) | (4u << 24);
    f->cfg_width = 64u | (64u << 8) | (6u << 16);
    f->cfg_ep = 16u | (8u << 8) | (8u << 16);
    f->num_routers = 16;
    f->updown = 0;
    f->hdr_w = 19;
    f->pl_w = 72;
    for (r = 0; r < 16; r++) {
      const uint32_t x = r & 3u;
      const uint32_t y = r >> 2;
      f->ep[r] = (r < 8) ? ORI_NOC_EP_MI_AXI4
                 : (r == 12 || r == 13) ? ORI_NOC_EP_SI_AXI4_LITE
                                        : ORI_NOC_EP_SI_AXI4;
      f->port_en[r] = (uint8_t)(1u | ((y < 3) ? 2u : 0u) | ((x < 3) ? 4u : 0u) |
                                ((y > 0) ? 8u : 0u) | ((x > 0) ? 16u : 0u));
    }
  }
}

static int is_mi(const fake_t *f, uint32_t node)
{
  return f->ep[node] == ORI_NOC_EP_MI_AXI4 || f->ep[node] == ORI_NOC_EP_MI_AXI4_LITE;
}

static int has_ni(const fake_t *f, uint32_t node) { return f->ep[node] != ORI_NOC_EP_NONE; }

/* Log port present: router ports by topology, port 5 with an NI (reliability specification,
 * "Log ports and presence"). */
static int log_port_present(const fake_t *f, uint32_t node, uint32_t port)
{
  if (port == ORI_NOC_LOG_PORT_NI) return has_ni(f, node);
  return (f->port_en[node] >> port) & 1u;
}

static uint32_t mask_of(uint32_t width, uint32_t word)
{
  const uint32_t lo = 32u * word;
  if (width >= lo + 32u) return 0xFFFFFFFFu;
  if (width <= lo) return 0;
  return (1u << (width - lo)) - 1u;
}

/* ------------------------------------------------------------------------------------------ */
/* Events (reliability specification, "Error log node")                                        */
/* ------------------------------------------------------------------------------------------ */
/* A counter event: 16 bits, saturating; the event that brings the counter to 0xFFFF sets the
 * counter-overflow flag, later ones change nothing (reliability specification, "Error log
 * node"). */
static void count_event(fake_node_t *n, uint16_t *cnt)
{
  if (*cnt == 0xFFFFu) return;
  (*cnt)++;
  if (*cnt == 0xFFFFu) n->cnt_ovf = 1;
}

static void capture(fake_node_t *n, uint32_t kind, uint32_t info, uint32_t ni)
{
  if (n->cap_valid) {
    n->overflow = 1;
    return;
  }
  n->cap_valid = 1;
  n->cap_kind = kind;
  n->cap_info = info;
  n->cap_ni = ni;
}

void fake_err_event(fake_t *f, uint32_t node, uint32_t port, uint32_t kind, uint32_t vc,
                    uint32_t syndrome, uint32_t src, uint32_t dst)
{
  fake_node_t *n = &f->node[node];
  if (!log_port_present(f, node, port) || kind < 1 || kind > 6) return;
  count_event(n, &n->cnt[port][kind - 1]);
  /* Corrected events are only counted. */
  if (kind == ORI_NOC_ERR_HDR_CORR || kind == ORI_NOC_ERR_PL_CORR) return;
  capture(n, kind | (port << 4) | ((vc & 3u) << 8),
          (syndrome & 0xFFu) | ((src & 0x1Fu) << 16) | ((dst & 0x1Fu) << 24), 0);
}

void fake_ni_event(fake_t *f, uint32_t node, uint32_t bits)
{
  fake_node_t *n = &f->node[node];
  uint32_t k;
  uint32_t cap_bits;
  if (!has_ni(f, node)) return;
  for (k = 0; k < ORI_NOC_NI_EVT_KINDS; k++) {
    if ((bits >> k) & 1u) count_event(n, &n->ni_cnt[k]);
  }
  /* decerr and proto_err are answers, not faults: they never capture. */
  cap_bits = bits & 0x3FFu & ~(NI_EVT_DECERR | NI_EVT_PROTO_ERR);
  if (cap_bits != 0) capture(n, ORI_NOC_ERR_NI | (ORI_NOC_LOG_PORT_NI << 4), 0, cap_bits);
  if (bits & (NI_EVT_TIMEOUT | NI_EVT_SUB_TIMEOUT)) n->timeout_flag = 1;
}

/* ------------------------------------------------------------------------------------------ */
/* Link-layer log (reliability specification, "Link-layer log")                                */
/* ------------------------------------------------------------------------------------------ */
void fake_set_link(fake_t *f, int on)
{
  f->link = on != 0;
  if (on) f->cfg_ep |= ORI_REGS__CFG_EP__LINK_RETRY_bm;
  else f->cfg_ep &= ~(uint32_t)ORI_REGS__CFG_EP__LINK_RETRY_bm;
}

static uint32_t link_status(const fake_node_t *n)
{
  return (n->link_cap_valid ? ORI_NOC_LINK_STATUS_CAPTURED : 0u) |
         (n->link_overflow ? ORI_NOC_LINK_STATUS_OVERFLOW : 0u) |
         (n->link_cnt_ovf ? ORI_NOC_LINK_STATUS_CNT_OVERFLOW : 0u) |
         (n->link_failed_flag ? ORI_NOC_LINK_STATUS_FAILED : 0u);
}

static void link_count(fake_node_t *n, uint16_t *cnt)
{
  if (*cnt == 0xFFFFu) return;
  (*cnt)++;
  if (*cnt == 0xFFFFu) n->link_cnt_ovf = 1;
}

/* Every event is a capture candidate; counters for kinds 1..5 (k = kind - 1); a failure
 * event sets link failed and has no counter. */
void fake_link_event(fake_t *f, uint32_t node, uint32_t port, uint32_t kind, uint32_t exp_seq,
                     uint32_t rcv_seq)
{
  fake_node_t *n = &f->node[node];
  if (!f->link || !log_port_present(f, node, port) || kind < ORI_NOC_LINK_ERR_CTRL ||
      kind > ORI_NOC_LINK_ERR_FAIL) {
    return;
  }
  if (kind == ORI_NOC_LINK_ERR_FAIL) n->link_failed_flag = 1;
  else link_count(n, &n->link_cnt[port][kind - 1u]);
  if (n->link_cap_valid) {
    n->link_overflow = 1;
    return;
  }
  n->link_cap_valid = 1;
  n->link_cap = kind | (port << 4) | ((exp_seq & 0xFFu) << 16) | ((rcv_seq & 0xFFu) << 24);
}

void fake_link_perf(fake_t *f, uint32_t node, uint32_t port, uint32_t retries,
                    uint32_t replays, int failed)
{
  fake_node_t *n = &f->node[node];
  uint32_t i;
  if (!f->link || !log_port_present(f, node, port)) return;
  for (i = 0; i < retries; i++) link_count(n, &n->link_cnt[port][ORI_NOC_LINK_CNT_RETRY]);
  for (i = 0; i < replays; i++) link_count(n, &n->link_cnt[port][ORI_NOC_LINK_CNT_REPLAY]);
  /* A rising failed level sets LINK_STATUS.failed. */
  if (failed && ((n->link_failed >> port) & 1u) == 0) {
    n->link_failed |= 1u << port;
    n->link_failed_flag = 1;
  }
}

/* ERR_STATUS; bit 4 (link, read-only) while any LINK_STATUS bit is set. */
static uint32_t err_status(const fake_node_t *n)
{
  return (n->cap_valid ? 1u : 0u) | (n->overflow ? 2u : 0u) | (n->cnt_ovf ? 4u : 0u) |
         (n->timeout_flag ? 8u : 0u) | (link_status(n) != 0 ? ORI_NOC_ERR_STATUS_LINK : 0u);
}

/* IRQ_STATUS: OR of every node's error flag (capture, overflow, counter overflow) and timeout
 * flag. */
static uint32_t irq_status(const fake_t *f)
{
  uint32_t s = 0;
  uint32_t r;
  for (r = 0; r < f->num_routers; r++) {
    const fake_node_t *n = &f->node[r];
    if (n->cap_valid || n->overflow || n->cnt_ovf || link_status(n) != 0) s |= 1u;
    if (n->timeout_flag) s |= 2u;
  }
  return s;
}

/* ERR_GROUP: bit r while ERR_STATUS of node r is nonzero. */
static uint32_t err_group(const fake_t *f)
{
  uint32_t g = 0;
  uint32_t r;
  for (r = 0; r < f->num_routers; r++) {
    if (err_status(&f->node[r]) != 0) g |= 1u << r;
  }
  return g;
}

/* ------------------------------------------------------------------------------------------ */
/* Node registers                                                                              */
/* ------------------------------------------------------------------------------------------ */
/* MI address regions and route tables; returns 1 for err. */
static int access_mi_router(fake_t *f, uint32_t node, uint32_t offset, int write,
                            uint32_t wdata, uint32_t *rdata)
{
  if (offset < 0x200u) {
    const uint32_t region = offset >> 4;
    const uint32_t reg = (offset >> 2) & 3u;
    if (!is_mi(f, node) || offset >= 0x100u || reg == 3u) return 1;
    if (write) {
      if (reg == 2u && (wdata & ORI_NOC_MI_CTRL_DEST_MASK) >= f->num_routers) return 1;
      if (reg == 2u && f->first_ctrl_write_enable < 0) {
        f->first_ctrl_write_enable = (wdata & ORI_NOC_MI_CTRL_ENABLE) != 0;
      }
      /* Base and limit are page numbers of PageW = 20 bits; the bits above read 0 (AXI
       * network interface specification, "Address decode"). */
      if (reg < 2u) wdata &= FAKE_PAGE_MASK;
      if (reg == 1u) wdata &= ~f->limit_stuck_low;
      if (reg == 2u) wdata &= ORI_NOC_MI_CTRL_ENABLE | ORI_NOC_MI_CTRL_DEST_MASK;
      f->region[node][region][reg] = wdata;
    } else {
      *rdata = f->region[node][region][reg];
    }
    return 0;
  }
  {
    const uint32_t idx = (offset - 0x400u) >> 2;
    const uint32_t dst = idx >> 1;
    const uint32_t ph = idx & 1u;
    if (!f->updown || dst >= f->num_routers) return 1;
    if (write) {
      f->tbl_entry[node][dst][ph] = (uint8_t)(wdata & 0xFu);
      f->tbl_par[node][dst][ph] =
          (uint8_t)(fake_parity4(wdata) ^ ((wdata & ORI_NOC_ROUTE_WR_INJECT_PARITY) ? 1u : 0u));
    } else {
      const uint32_t e = f->tbl_entry[node][dst][ph];
      const uint32_t p = f->tbl_par[node][dst][ph];
      *rdata = e | (p << 4) | ((p ^ fake_parity4(e)) << 5);
    }
    return 0;
  }
}

/* Error-log node, 0x200 - 0x3FF (reliability specification, "Node registers"). */
static int access_log(fake_t *f, uint32_t node, uint32_t offset, int write, uint32_t wdata,
                      uint32_t *rdata)
{
  fake_node_t *n = &f->node[node];
  if (offset >= ORI_NOC_INJ_BASE && offset < ORI_NOC_INJ_BASE + 6u * 32u) {
    const uint32_t port = (offset - ORI_NOC_INJ_BASE) >> 5;
    const uint32_t word = ((offset - ORI_NOC_INJ_BASE) & 31u) >> 2;
    uint32_t m;
    if (word >= 6) return 1;
    if (!log_port_present(f, node, port)) return 0; /* accepted, no effect, reads 0 */
    m = (word == 0) ? 0x1Fu : (word == 1) ? mask_of(f->hdr_w, 0) : mask_of(f->pl_w, word - 2);
    if (write) {
      n->inj[port][word] = wdata & m;
      if (word == 0) n->inj_ctrl_reads[port] = 0;
    } else {
      /* A once-injection fires after inj_fire_reads reads of its control (traffic). */
      if (word == 0 && (n->inj[port][0] & 3u) == ORI_NOC_INJ_CTRL_ARM &&
          ++n->inj_ctrl_reads[port] > f->inj_fire_reads) {
        n->inj[port][0] &= ~ORI_NOC_INJ_CTRL_ARM;
      }
      *rdata = n->inj[port][word];
    }
    return 0;
  }
  if (offset >= ORI_NOC_ERR_CNT_BASE && offset < ORI_NOC_ERR_CNT_BASE + 6u * 32u) {
    const uint32_t port = (offset - ORI_NOC_ERR_CNT_BASE) >> 5;
    const uint32_t kind = ((offset - ORI_NOC_ERR_CNT_BASE) & 31u) >> 2;
    if (kind >= ORI_NOC_ERR_KINDS || write) return 1;
    *rdata = n->cnt[port][kind];
    return 0;
  }
  if (offset >= ORI_NOC_NI_EVT_CNT_BASE && offset < ORI_NOC_NI_EVT_CNT_BASE + 32u) {
    if (write) return 1;
    *rdata = n->ni_cnt[(offset - ORI_NOC_NI_EVT_CNT_BASE) >> 2];
    return 0;
  }
  /* The AXI5 event counters 8 and 9 (reliability specification, "Error log node"). */
  if (offset >= ORI_NOC_NI_EVT_CNT1_BASE &&
      offset < ORI_NOC_NI_EVT_CNT1_BASE + 4u * (ORI_NOC_NI_EVT_KINDS - ORI_NOC_NI_EVT_CNT0_KINDS)) {
    if (write) return 1;
    *rdata = n->ni_cnt[ORI_NOC_NI_EVT_CNT0_KINDS + ((offset - ORI_NOC_NI_EVT_CNT1_BASE) >> 2)];
    return 0;
  }
  switch (offset) {
    case ORI_NOC_ERR_STATUS:
      if (write) {
        /* Write-1-to-clear, bit by bit: captured releases the capture and keeps overflow. */
        n->status_clear_writes++;
        if (wdata & 1u) n->cap_valid = 0;
        if (wdata & 2u) n->overflow = 0;
        if (wdata & 4u) n->cnt_ovf = 0;
        if (wdata & 8u) n->timeout_flag = 0;
        return 0;
      }
      f->status_reads++;
      *rdata = err_status(n);
      if (f->race_armed && node == f->race_node) {
        f->race_armed = 0;
        f->races++;
        if (f->race_kind == 0) fake_ni_event(f, node, NI_EVT_TIMEOUT);
        else fake_err_event(f, node, f->race_port, f->race_kind, 1, 0x11, 0, node);
      }
      return 0;
    case ORI_NOC_ERR_CLEAR:
      /* Bit 1 zeroes the counters and keeps every flag; bit 0 has no effect. */
      if (write) {
        n->err_clear_writes++;
        if (wdata & ORI_NOC_ERR_CLEAR_COUNTERS) {
          memset(n->cnt, 0, sizeof(n->cnt));
          memset(n->ni_cnt, 0, sizeof(n->ni_cnt));
        }
      }
      return 0;
    case ORI_NOC_ERR_CAP_KIND:
    case ORI_NOC_ERR_CAP_INFO:
    case ORI_NOC_ERR_CAP_NI:
      if (write) return 1;
      /* The capture registers read zero while no capture is held. */
      *rdata = !n->cap_valid                       ? 0u
               : (offset == ORI_NOC_ERR_CAP_KIND) ? n->cap_kind
               : (offset == ORI_NOC_ERR_CAP_INFO) ? n->cap_info
                                                  : n->cap_ni;
      return 0;
    default: return 1;
  }
}

/* Counter node, 0x800 - 0xBFF (register specification, counter node). Absent ports, NI or MI
 * read 0; counters are read-only; unmapped offsets answer err. */
static int access_cnt(fake_t *f, uint32_t node, uint32_t offset, int write, uint32_t wdata,
                      uint32_t *rdata)
{
  fake_node_t *n = &f->node[node];
  if (offset == ORI_NOC_NI_CTRL) {
    if (write && (wdata & ORI_NOC_NI_CTRL_FENCE_CLEAR) && has_ni(f, node)) n->fence_clears++;
    return 0;
  }
  if (write) return 1;
  if (offset < ORI_NOC_CNT_PORT_BASE + 5u * 16u) {
    const uint32_t p = (offset - ORI_NOC_CNT_PORT_BASE) >> 4;
    const uint32_t w = (offset >> 2) & 3u;
    *rdata = (w == 3u || !((f->port_en[node] >> p) & 1u)) ? 0u : n->port_cnt[p][w];
    return 0;
  }
  if (offset == ORI_NOC_CNT_GATED) {
    *rdata = n->gated;
    return 0;
  }
  if ((offset >= ORI_NOC_CNT_NI_INJ && offset < ORI_NOC_CNT_NI_INJ + 12u) ||
      (offset >= ORI_NOC_CNT_NI_EJ && offset < ORI_NOC_CNT_NI_EJ + 12u)) {
    const uint32_t c = (offset & 0xFu) >> 2;
    const uint32_t v = (offset < ORI_NOC_CNT_NI_EJ) ? n->ni_inj[c] : n->ni_ej[c];
    *rdata = has_ni(f, node) ? v : 0u;
    return 0;
  }
  if (offset >= ORI_NOC_CNT_MI_RD_COUNT && offset <= ORI_NOC_CNT_MI_WR_LAT_MAX) {
    *rdata = is_mi(f, node) ? n->mi[(offset - ORI_NOC_CNT_MI_RD_COUNT) >> 2] : 0u;
    return 0;
  }
  if (offset == ORI_NOC_NI_STATUS || offset == ORI_NOC_NI_FENCED_CNT) {
    *rdata = !has_ni(f, node) ? 0u : (offset == ORI_NOC_NI_STATUS) ? n->ni_status : n->fenced_cnt;
    return 0;
  }
  return 1;
}

/* Link-layer log, 0xC00 - 0xFFF; returns 1 for err (every offset without the link layer;
 * unmapped offsets, writes to read-only registers). Absent ports read 0, writes no effect. */
static int access_link(fake_t *f, uint32_t node, uint32_t offset, int write, uint32_t wdata,
                       uint32_t *rdata)
{
  fake_node_t *n = &f->node[node];
  if (!f->link) return 1;
  if (offset >= ORI_NOC_LINK_CNT_BASE &&
      offset < ORI_NOC_LINK_CNT_BASE + ORI_NOC_LOG_PORTS * ORI_NOC_LINK_CNT_PORT_STRIDE) {
    const uint32_t port = (offset - ORI_NOC_LINK_CNT_BASE) / ORI_NOC_LINK_CNT_PORT_STRIDE;
    const uint32_t kind = ((offset - ORI_NOC_LINK_CNT_BASE) % ORI_NOC_LINK_CNT_PORT_STRIDE) >> 2;
    if (kind >= ORI_NOC_LINK_CNT_KINDS || write) return 1;
    *rdata = log_port_present(f, node, port) ? n->link_cnt[port][kind] : 0u;
    return 0;
  }
  if (offset >= ORI_NOC_LINK_INJ_BASE &&
      offset < ORI_NOC_LINK_INJ_BASE + ORI_NOC_LOG_PORTS * ORI_NOC_LINK_INJ_PORT_STRIDE) {
    const uint32_t port = (offset - ORI_NOC_LINK_INJ_BASE) / ORI_NOC_LINK_INJ_PORT_STRIDE;
    const uint32_t word = ((offset - ORI_NOC_LINK_INJ_BASE) % ORI_NOC_LINK_INJ_PORT_STRIDE) >> 2;
    const uint32_t arms = ORI_NOC_LINK_INJ_FWD_ARM | ORI_NOC_LINK_INJ_BWD_ARM;
    if (word >= 3u) return 1;
    if (!log_port_present(f, node, port)) return 0;
    if (write) {
      n->link_inj[port][word] = word == 0 ? (wdata & 0xFu) : wdata;
      if (word == 0) n->link_inj_ctrl_reads[port] = 0;
      return 0;
    }
    /* A once-arm (without its every bit) fires after inj_fire_reads reads of the control. */
    if (word == 0 && (n->link_inj[port][0] & arms) != 0 &&
        ++n->link_inj_ctrl_reads[port] > f->inj_fire_reads) {
      if ((n->link_inj[port][0] & ORI_NOC_LINK_INJ_FWD_EVERY) == 0) {
        n->link_inj[port][0] &= ~ORI_NOC_LINK_INJ_FWD_ARM;
      }
      if ((n->link_inj[port][0] & ORI_NOC_LINK_INJ_BWD_EVERY) == 0) {
        n->link_inj[port][0] &= ~ORI_NOC_LINK_INJ_BWD_ARM;
      }
    }
    *rdata = n->link_inj[port][word];
    return 0;
  }
  switch (offset) {
    case ORI_NOC_LINK_STATUS:
      if (write) {
        n->link_status_clear_writes++;
        if (wdata & ORI_NOC_LINK_STATUS_CAPTURED) n->link_cap_valid = 0;
        if (wdata & ORI_NOC_LINK_STATUS_OVERFLOW) n->link_overflow = 0;
        if (wdata & ORI_NOC_LINK_STATUS_CNT_OVERFLOW) n->link_cnt_ovf = 0;
        if (wdata & ORI_NOC_LINK_STATUS_FAILED) n->link_failed_flag = 0;
        return 0;
      }
      *rdata = link_status(n);
      return 0;
    case ORI_NOC_LINK_FAILED:
      if (write) return 1;
      *rdata = n->link_failed;
      return 0;
    case ORI_NOC_LINK_CAP:
      if (write) return 1;
      *rdata = n->link_cap_valid ? n->link_cap : 0u;
      return 0;
    case ORI_NOC_LINK_CLEAR:
      if (write) {
        n->link_clear_writes++;
        if (wdata & ORI_NOC_LINK_CLEAR_COUNTERS) memset(n->link_cnt, 0, sizeof(n->link_cnt));
      }
      return 0;
    default: return 1;
  }
}

/* Node access at a stop; returns 1 for err. */
static int node_access(fake_t *f, uint32_t node, uint32_t offset, int write, uint32_t wdata,
                       uint32_t *rdata)
{
  *rdata = 0;
  if (offset < 0x200u || (offset >= 0x400u && offset < 0x800u)) {
    return access_mi_router(f, node, offset, write, wdata, rdata);
  }
  if (offset < 0x400u) return access_log(f, node, offset, write, wdata, rdata);
  if (offset < 0xC00u) return access_cnt(f, node, offset, write, wdata, rdata);
  return access_link(f, node, offset, write, wdata, rdata);
}

/* One transfer of the node register window (register specification, "Node register window").
 * paddr[1:0] are ignored. A failure sets its NODE_ERR flag, loads NODE_ERR_ADDR when NODE_ERR
 * was zero, and a failed read returns 0. */
static uint32_t window_access(fake_t *f, uint32_t addr, int write, uint32_t wdata)
{
  const uint32_t node = (addr >> 12) & 0x1Fu;
  const uint32_t offset = addr & 0xFFCu;
  uint32_t rdata = 0;
  uint32_t flag = 0;
  if (write) f->window_writes++;
  else f->window_reads++;
  if (node >= f->num_routers) {
    flag = 4u; /* no stop takes it: unanswered */
  } else if (f->hang) {
    flag = 2u; /* the chain's time-out */
  } else {
    f->node_accesses++;
    if (node_access(f, node, offset, write, wdata, &rdata)) flag = 1u;
  }
  if (flag != 0) {
    f->node_errs++;
    if (f->node_err == 0) f->node_err_addr = offset | (node << 16) | (write ? 0x80000000u : 0u);
    f->node_err |= flag;
    rdata = 0;
  }
  return rdata;
}

/* QUIESCE_ACK follows QUIESCE_REQ bit by bit after ack_latency reads (never for the stuck
 * bits). */
static uint32_t quiesce_ack_read(fake_t *f)
{
  uint32_t b;
  for (b = 0; b < 32; b++) {
    const uint32_t m = 1u << b;
    if (((f->quiesce_req ^ f->quiesce_ack) & m) == 0 || (f->ack_stuck_mask & m)) continue;
    if (f->ack_countdown[b] >= f->ack_latency) {
      f->quiesce_ack ^= m;
      f->ack_countdown[b] = 0;
    } else {
      f->ack_countdown[b]++;
    }
  }
  return f->quiesce_ack;
}

static uint32_t fake_read(fake_t *f, uint32_t offset)
{
  if (offset == OFF(ID)) return f->id;
  if (offset == OFF(VERSION)) return f->version;
  if (offset == OFF(CFG_TOPO)) return f->cfg_topo;
  if (offset == OFF(CFG_WIDTH)) return f->cfg_width;
  if (offset == OFF(CFG_EP)) return f->cfg_ep;
  if (offset == OFF(CTRL)) return f->ctrl;
  if (offset == OFF(TIMEOUT_LIMIT)) return f->timeout_limit;
  if (offset == OFF(TIMEOUT_PRESCALE)) return f->prescale;
  if (offset == OFF_SI_TIMEOUT_LIMIT) return f->si_timeout_limit;
  if (offset == OFF(IRQ_STATUS)) {
    f->irq_status_reads++;
    return irq_status(f);
  }
  if (offset == OFF(IRQ_ENABLE)) return f->irq_enable;
  if (offset == OFF(IRQ_TEST)) return f->irq_test;
  if (offset == OFF_CNT_CTRL) return f->cnt_ctrl;
  if (offset == OFF_QUIESCE_REQ) return f->quiesce_req;
  if (offset == OFF_QUIESCE_ACK) return quiesce_ack_read(f);
  if (offset == OFF(NODE_ERR)) {
    f->node_err_reads++;
    return f->node_err;
  }
  if (offset == OFF(NODE_ERR_ADDR)) return f->node_err_addr;
  if (offset == OFF(ERR_GROUP)) {
    f->group_reads++;
    return err_group(f);
  }
  if (offset >= FAKE_WINDOW_BASE && offset < FAKE_WINDOW_END) {
    return window_access(f, offset, 0, 0);
  }
  f->bad_register++;
  return 0;
}

static void fake_write(fake_t *f, uint32_t offset, uint32_t value)
{
  if (offset == OFF(CTRL)) {
    f->ctrl = value & 3u;
  } else if (offset == OFF(TIMEOUT_LIMIT)) {
    f->timeout_limit = value & 0xFFFFu;
  } else if (offset == OFF(TIMEOUT_PRESCALE)) {
    f->prescale = value & 0xFFFFu;
  } else if (offset == OFF_SI_TIMEOUT_LIMIT) {
    f->si_timeout_limit = value & 0xFFFFu;
  } else if (offset == OFF(IRQ_ENABLE)) {
    f->irq_enable = value & 3u;
  } else if (offset == OFF(IRQ_TEST)) {
    f->irq_test = value & 3u;
  } else if (offset == OFF_CNT_CTRL) {
    f->cnt_ctrl = value & (ORI_NOC_CNT_CTRL_ENABLE | ORI_NOC_CNT_CTRL_FREEZE);
    if (value & ORI_NOC_CNT_CTRL_CLEAR) {
      uint32_t r;
      f->cnt_clears++;
      for (r = 0; r < f->num_routers; r++) {
        fake_node_t *n = &f->node[r];
        memset(n->port_cnt, 0, sizeof(n->port_cnt));
        memset(n->ni_inj, 0, sizeof(n->ni_inj));
        memset(n->ni_ej, 0, sizeof(n->ni_ej));
        memset(n->mi, 0, sizeof(n->mi));
        n->gated = 0;
        n->fenced_cnt = 0;
      }
    }
  } else if (offset == OFF_QUIESCE_REQ) {
    f->quiesce_req = value;
  } else if (offset == OFF(NODE_ERR)) {
    f->node_err_clears++;
    f->node_err &= ~(value & 0xFu);
  } else if (offset >= FAKE_WINDOW_BASE && offset < FAKE_WINDOW_END) {
    (void)window_access(f, offset, 1, value);
  } else {
    f->bad_register++;
  }
}

/* HAL of the platform: here, the fake. */
uint32_t ori_hal_read32(void *ctx, uint32_t offset) { return fake_read((fake_t *)ctx, offset); }

void ori_hal_write32(void *ctx, uint32_t offset, uint32_t value)
{
  fake_write((fake_t *)ctx, offset, value);
}
