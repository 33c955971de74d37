/* ori_noc_rel.c: interrupt service, error logs, error injection, performance counters,
 * quiesce and timeouts (reliability specification, "Error log node", "Summary chain and
 * interrupts", "Error injection"; register specification, global registers and the counter
 * node). The C driver document describes the API.
 *
 * Every node register is reached through the status-chain window (ori_noc_node_read and
 * ori_noc_node_write of ori_noc_drv.c); global registers through the HAL. Every wait is a poll
 * loop bounded by a caller's count or by noc->poll_limit.
 */
#include <stddef.h>
#include <string.h>

#include "ori_noc_drv.h"
#include "ori_regs.h"

/* Global register offsets, from the generated register header. */
#define REG_CTRL ((uint32_t)offsetof(ori_regs_t, CTRL))
#define REG_TIMEOUT_LIMIT ((uint32_t)offsetof(ori_regs_t, TIMEOUT_LIMIT))
#define REG_TIMEOUT_PRESCALE ((uint32_t)offsetof(ori_regs_t, TIMEOUT_PRESCALE))
#define REG_IRQ_STATUS ((uint32_t)offsetof(ori_regs_t, IRQ_STATUS))
#define REG_IRQ_ENABLE ((uint32_t)offsetof(ori_regs_t, IRQ_ENABLE))
#define REG_IRQ_TEST ((uint32_t)offsetof(ori_regs_t, IRQ_TEST))
#define REG_SI_TIMEOUT_LIMIT ((uint32_t)offsetof(ori_regs_t, SI_TIMEOUT_LIMIT))
#define REG_CNT_CTRL ((uint32_t)offsetof(ori_regs_t, CNT_CTRL))
#define REG_QUIESCE_REQ ((uint32_t)offsetof(ori_regs_t, QUIESCE_REQ))
#define REG_QUIESCE_ACK ((uint32_t)offsetof(ori_regs_t, QUIESCE_ACK))

#define LIMIT16 0xFFFFu
#define IRQ_MASK (ORI_NOC_IRQ_ERROR | ORI_NOC_IRQ_TIMEOUT)
#define CTRL_MASK (ORI_NOC_CTRL_CLKGATE_EN | ORI_NOC_CTRL_ERR_REPORT_EN)

static int ready(const ori_noc_t *noc)
{
  if (noc == NULL) return ORI_NOC_EINVAL;
  return noc->initialized ? ORI_NOC_OK : ORI_NOC_ESTATE;
}

static uint32_t rd(const ori_noc_t *noc, uint32_t offset)
{
  return ori_hal_read32(noc->hal_ctx, offset);
}

static void wr(const ori_noc_t *noc, uint32_t offset, uint32_t value)
{
  ori_hal_write32(noc->hal_ctx, offset, value);
}

/* Write a global register and read it back under mask. */
static int wr_verify(ori_noc_t *noc, uint32_t offset, uint32_t value, uint32_t mask)
{
  uint32_t back;
  wr(noc, offset, value);
  back = rd(noc, offset) & mask;
  if (back != (value & mask)) {
    noc->fail_node = 0;
    noc->fail_offset = offset;
    noc->fail_status = 0;
    noc->fail_rdata = back;
    return ORI_NOC_EVERIFY;
  }
  return ORI_NOC_OK;
}

static uint32_t bound(const ori_noc_t *noc, uint32_t polls)
{
  return polls != 0 ? polls : noc->poll_limit;
}

/* ------------------------------------------------------------------------------------------ */
/* Interrupts, CTRL                                                                            */
/* ------------------------------------------------------------------------------------------ */
int ori_noc_irq_status(ori_noc_t *noc, uint32_t *status)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (status == NULL) return ORI_NOC_EINVAL;
  *status = rd(noc, REG_IRQ_STATUS) & IRQ_MASK;
  return ORI_NOC_OK;
}

int ori_noc_irq_enable(ori_noc_t *noc, uint32_t mask)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if ((mask & ~IRQ_MASK) != 0) return ORI_NOC_EINVAL;
  return wr_verify(noc, REG_IRQ_ENABLE, mask, IRQ_MASK);
}

int ori_noc_irq_test(ori_noc_t *noc, uint32_t mask)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if ((mask & ~IRQ_MASK) != 0) return ORI_NOC_EINVAL;
  return wr_verify(noc, REG_IRQ_TEST, mask, IRQ_MASK);
}

int ori_noc_ctrl_set(ori_noc_t *noc, uint32_t ctrl)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if ((ctrl & ~CTRL_MASK) != 0) return ORI_NOC_EINVAL;
  return wr_verify(noc, REG_CTRL, ctrl, CTRL_MASK);
}

int ori_noc_ctrl_get(ori_noc_t *noc, uint32_t *ctrl)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (ctrl == NULL) return ORI_NOC_EINVAL;
  *ctrl = rd(noc, REG_CTRL) & CTRL_MASK;
  return ORI_NOC_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Error logs                                                                                  */
/* ------------------------------------------------------------------------------------------ */
static int node_ok(const ori_noc_t *noc, uint32_t node)
{
  return node < noc->fabric.num_routers;
}

/* Read the capture (when one is held) and, with ORI_NOC_LOG_COUNTERS, every counter. */
static int read_log(ori_noc_t *noc, uint32_t node, uint32_t status, uint32_t flags,
                    ori_noc_err_rec_t *rec)
{
  int rc = ORI_NOC_OK;
  uint32_t p;
  uint32_t k;
  uint32_t v;

  memset(rec, 0, sizeof(*rec));
  rec->node = node;
  rec->status = status;
  rec->captured = (status & ORI_NOC_ERR_STATUS_CAPTURED) != 0;
  rec->overflow = (status & ORI_NOC_ERR_STATUS_OVERFLOW) != 0;
  rec->saturated = (status & ORI_NOC_ERR_STATUS_SATURATED) != 0;
  rec->timeout = (status & ORI_NOC_ERR_STATUS_TIMEOUT) != 0;
  if (rec->captured) {
    rc = ori_noc_node_read(noc, node, ORI_NOC_ERR_CAP_KIND, &rec->cap_kind_raw);
    if (rc == ORI_NOC_OK) {
      rc = ori_noc_node_read(noc, node, ORI_NOC_ERR_CAP_INFO, &rec->cap_info_raw);
    }
    if (rc == ORI_NOC_OK) {
      rc = ori_noc_node_read(noc, node, ORI_NOC_ERR_CAP_NI, &rec->cap_ni_raw);
    }
    if (rc != ORI_NOC_OK) return rc;
    rec->kind = (uint8_t)(rec->cap_kind_raw & 0x7u);
    rec->port = (uint8_t)((rec->cap_kind_raw >> 4) & 0x7u);
    rec->vc = (uint8_t)((rec->cap_kind_raw >> 8) & 0x3u);
    rec->syndrome = (uint8_t)(rec->cap_info_raw & 0xFFu);
    rec->src = (uint8_t)((rec->cap_info_raw >> 16) & 0x1Fu);
    rec->dst = (uint8_t)((rec->cap_info_raw >> 24) & 0x1Fu);
    rec->ni_evt = (uint8_t)(rec->cap_ni_raw & 0xFFu);
  }
  if ((flags & ORI_NOC_LOG_COUNTERS) == 0) return ORI_NOC_OK;
  for (p = 0; p < ORI_NOC_LOG_PORTS; p++) {
    for (k = 0; k < ORI_NOC_ERR_KINDS; k++) {
      rc = ori_noc_err_count(noc, node, p, k, &v);
      if (rc != ORI_NOC_OK) return rc;
      rec->cnt[p][k] = (uint16_t)v;
    }
  }
  for (k = 0; k < ORI_NOC_NI_EVT_KINDS; k++) {
    rc = ori_noc_ni_evt_count(noc, node, k, &v);
    if (rc != ORI_NOC_OK) return rc;
    rec->ni_cnt[k] = (uint16_t)v;
  }
  rec->has_counts = 1;
  return ORI_NOC_OK;
}

static uint32_t clear_bits(uint32_t flags)
{
  return ORI_NOC_ERR_CLEAR_CAPTURE |
         ((flags & ORI_NOC_LOG_CLEAR_COUNTERS) ? ORI_NOC_ERR_CLEAR_COUNTERS : 0u);
}

int ori_noc_errlog_clear(ori_noc_t *noc, uint32_t node, uint32_t what)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!node_ok(noc, node) || what == 0 ||
      (what & ~(ORI_NOC_ERR_CLEAR_CAPTURE | ORI_NOC_ERR_CLEAR_COUNTERS)) != 0) {
    return ORI_NOC_EINVAL;
  }
  return ori_noc_node_write(noc, node, ORI_NOC_ERR_CLEAR, what);
}

int ori_noc_errlog_read(ori_noc_t *noc, uint32_t node, uint32_t flags, ori_noc_err_rec_t *rec)
{
  uint32_t status = 0;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (rec == NULL || !node_ok(noc, node)) return ORI_NOC_EINVAL;
  rc = ori_noc_node_read(noc, node, ORI_NOC_ERR_STATUS, &status);
  if (rc == ORI_NOC_OK) rc = read_log(noc, node, status, flags, rec);
  if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_NO_CLEAR) == 0) {
    rc = ori_noc_errlog_clear(noc, node, clear_bits(flags));
  }
  return rc;
}

int ori_noc_err_count(ori_noc_t *noc, uint32_t node, uint32_t port, uint32_t kind,
                      uint32_t *count)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (count == NULL || !node_ok(noc, node) || port >= ORI_NOC_LOG_PORTS ||
      kind >= ORI_NOC_ERR_KINDS) {
    return ORI_NOC_EINVAL;
  }
  return ori_noc_node_read(noc, node,
                           ORI_NOC_ERR_CNT_BASE + ORI_NOC_ERR_CNT_PORT_STRIDE * port + 4u * kind,
                           count);
}

int ori_noc_ni_evt_count(ori_noc_t *noc, uint32_t node, uint32_t evt, uint32_t *count)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (count == NULL || !node_ok(noc, node) || evt >= ORI_NOC_NI_EVT_KINDS) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, node, ORI_NOC_NI_EVT_CNT_BASE + 4u * evt, count);
}

int ori_noc_irq_service(ori_noc_t *noc, uint32_t flags, ori_noc_err_rec_t *recs,
                        uint32_t max_recs, ori_noc_irq_result_t *res)
{
  const uint32_t flag_mask =
      ORI_NOC_ERR_STATUS_CAPTURED | ORI_NOC_ERR_STATUS_OVERFLOW | ORI_NOC_ERR_STATUS_TIMEOUT |
      ((flags & (ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_ALL_NODES)) ? ORI_NOC_ERR_STATUS_SATURATED
                                                               : 0u);
  uint32_t node;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (res == NULL || (recs == NULL && max_recs != 0)) return ORI_NOC_EINVAL;
  memset(res, 0, sizeof(*res));
  res->irq_status = rd(noc, REG_IRQ_STATUS) & IRQ_MASK;
  if (res->irq_status == 0 && (flags & ORI_NOC_LOG_ALL_NODES) == 0) return ORI_NOC_OK;

  for (node = 0; node < noc->fabric.num_routers; node++) {
    uint32_t status = 0;
    rc = ori_noc_node_read(noc, node, ORI_NOC_ERR_STATUS, &status);
    if (rc != ORI_NOC_OK) return rc;
    res->nodes_read++;
    if ((status & flag_mask) == 0) continue;
    if (res->num_recs >= max_recs) {
      res->pending++;
      continue;
    }
    rc = read_log(noc, node, status, flags, &recs[res->num_recs]);
    if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_NO_CLEAR) == 0) {
      rc = ori_noc_node_write(noc, node, ORI_NOC_ERR_CLEAR, clear_bits(flags));
    }
    if (rc != ORI_NOC_OK) return rc;
    res->num_recs++;
  }
  return ORI_NOC_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Error injection                                                                             */
/* ------------------------------------------------------------------------------------------ */
static uint32_t clog2(uint32_t n)
{
  uint32_t w = 0;
  while ((1u << w) < n && w < 31u) w++;
  return w;
}

/* Check bits of a SECDED code over k data bits: the smallest r with 2^(r-1) >= k + r. */
static uint32_t secded_chk_w(uint32_t k)
{
  uint32_t r = 2;
  while (r < 16u && (1u << (r - 1u)) < k + r) r++;
  return r;
}

int ori_noc_codeword_widths(const ori_noc_fabric_t *fabric, uint32_t *hdr_w, uint32_t *pl_w)
{
  uint32_t hk;
  if (fabric == NULL || fabric->num_routers < 2 || fabric->num_routers > ORI_NOC_MAX_ROUTERS ||
      fabric->flit_data_w == 0) {
    return ORI_NOC_EINVAL;
  }
  /* Header {head, tail, poison, vc[2], dst, src} (flit and link specification, "Header"). */
  hk = 5u + 2u * clog2(fabric->num_routers);
  if (hdr_w != NULL) *hdr_w = hk + secded_chk_w(hk);
  if (pl_w != NULL) *pl_w = fabric->flit_data_w + secded_chk_w(fabric->flit_data_w);
  return ORI_NOC_OK;
}

/* Nonzero when mask (words of 32 bits) has a bit at or beyond width. */
static int beyond(const uint32_t *mask, uint32_t words, uint32_t width)
{
  uint32_t w;
  for (w = 0; w < words; w++) {
    const uint32_t lo = 32u * w;
    uint32_t allowed;
    if (width >= lo + 32u) {
      allowed = 0xFFFFFFFFu;
    } else if (width <= lo) {
      allowed = 0;
    } else {
      allowed = (1u << (width - lo)) - 1u;
    }
    if ((mask[w] & ~allowed) != 0) return 1;
  }
  return 0;
}

static uint32_t inj_off(uint32_t port, uint32_t reg)
{
  return ORI_NOC_INJ_BASE + ORI_NOC_INJ_PORT_STRIDE * port + reg;
}

int ori_noc_inject_arm(ori_noc_t *noc, uint32_t router, const ori_noc_inj_t *inj)
{
  uint32_t hdr_w = 0;
  uint32_t pl_w = 0;
  uint32_t w;
  uint32_t back = 0;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (inj == NULL || !node_ok(noc, router) || inj->port >= ORI_NOC_LOG_PORTS || inj->vc > 3u ||
      inj->every > 1u) {
    return ORI_NOC_EINVAL;
  }
  rc = ori_noc_codeword_widths(&noc->fabric, &hdr_w, &pl_w);
  if (rc != ORI_NOC_OK) return rc;
  if (beyond(&inj->hdr_mask, 1, hdr_w) || beyond(inj->pl_mask, ORI_NOC_INJ_PL_WORDS, pl_w)) {
    return ORI_NOC_EINVAL;
  }
  /* Disarmed while the masks change, so no flit sees half-written masks. */
  rc = ori_noc_node_write(noc, router, inj_off(inj->port, ORI_NOC_INJ_CTRL), 0);
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_write(noc, router, inj_off(inj->port, ORI_NOC_INJ_HDR_MASK), inj->hdr_mask);
  }
  for (w = 0; rc == ORI_NOC_OK && w < ORI_NOC_INJ_PL_WORDS; w++) {
    rc = ori_noc_node_write(noc, router, inj_off(inj->port, ORI_NOC_INJ_PL_MASK0 + 4u * w),
                            inj->pl_mask[w]);
  }
  /* Read-back of the masks before arming (an absent port reads zero). */
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_read(noc, router, inj_off(inj->port, ORI_NOC_INJ_HDR_MASK), &back);
    if (rc == ORI_NOC_OK && back != inj->hdr_mask) {
      noc->fail_node = router;
      noc->fail_offset = inj_off(inj->port, ORI_NOC_INJ_HDR_MASK);
      noc->fail_status = 0;
      noc->fail_rdata = back;
      return ORI_NOC_EVERIFY;
    }
  }
  for (w = 0; rc == ORI_NOC_OK && w < ORI_NOC_INJ_PL_WORDS; w++) {
    const uint32_t off = inj_off(inj->port, ORI_NOC_INJ_PL_MASK0 + 4u * w);
    rc = ori_noc_node_read(noc, router, off, &back);
    if (rc == ORI_NOC_OK && back != inj->pl_mask[w]) {
      noc->fail_node = router;
      noc->fail_offset = off;
      noc->fail_status = 0;
      noc->fail_rdata = back;
      return ORI_NOC_EVERIFY;
    }
  }
  if (rc != ORI_NOC_OK) return rc;
  return ori_noc_node_write(noc, router, inj_off(inj->port, ORI_NOC_INJ_CTRL),
                            ORI_NOC_INJ_CTRL_ARM | (inj->every ? ORI_NOC_INJ_CTRL_EVERY : 0u) |
                                (inj->vc << ORI_NOC_INJ_CTRL_VC_BP));
}

int ori_noc_inject_disarm(ori_noc_t *noc, uint32_t router, uint32_t port)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!node_ok(noc, router) || port >= ORI_NOC_LOG_PORTS) return ORI_NOC_EINVAL;
  return ori_noc_node_write(noc, router, inj_off(port, ORI_NOC_INJ_CTRL), 0);
}

int ori_noc_inject_ctrl(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t *ctrl)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (ctrl == NULL || !node_ok(noc, router) || port >= ORI_NOC_LOG_PORTS) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, inj_off(port, ORI_NOC_INJ_CTRL), ctrl);
}

int ori_noc_inject_wait_fired(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t polls,
                              uint32_t *ctrl)
{
  uint32_t v = 0;
  uint32_t i;
  uint32_t n;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  n = bound(noc, polls);
  for (i = 0; i < n; i++) {
    rc = ori_noc_inject_ctrl(noc, router, port, &v);
    if (rc != ORI_NOC_OK) return rc;
    if ((v & ORI_NOC_INJ_CTRL_ARM) == 0) break;
  }
  if (ctrl != NULL) *ctrl = v;
  return (v & ORI_NOC_INJ_CTRL_ARM) ? ORI_NOC_ENOTREADY : ORI_NOC_OK;
}

int ori_noc_inject_route_parity(ori_noc_t *noc, uint32_t router, uint32_t dst, uint32_t phase)
{
  uint32_t raw = 0;
  int rc = ori_noc_route_entry_read(noc, router, dst, phase, &raw);
  if (rc != ORI_NOC_OK) return rc;
  return ori_noc_route_entry_write(noc, router, dst, phase, raw & ORI_NOC_ROUTE_ENTRY_MASK, 1);
}

/* ------------------------------------------------------------------------------------------ */
/* Counters                                                                                    */
/* ------------------------------------------------------------------------------------------ */
static int cnt_ctrl_bit(ori_noc_t *noc, uint32_t bit, int on)
{
  uint32_t v;
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  v = rd(noc, REG_CNT_CTRL) & (ORI_NOC_CNT_CTRL_ENABLE | ORI_NOC_CNT_CTRL_FREEZE);
  v = on ? (v | bit) : (v & ~bit);
  return wr_verify(noc, REG_CNT_CTRL, v, ORI_NOC_CNT_CTRL_ENABLE | ORI_NOC_CNT_CTRL_FREEZE);
}

int ori_noc_cnt_enable(ori_noc_t *noc, int enable)
{
  return cnt_ctrl_bit(noc, ORI_NOC_CNT_CTRL_ENABLE, enable);
}

int ori_noc_cnt_freeze(ori_noc_t *noc, int freeze)
{
  return cnt_ctrl_bit(noc, ORI_NOC_CNT_CTRL_FREEZE, freeze);
}

int ori_noc_cnt_clear(ori_noc_t *noc)
{
  uint32_t v;
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  v = rd(noc, REG_CNT_CTRL) & (ORI_NOC_CNT_CTRL_ENABLE | ORI_NOC_CNT_CTRL_FREEZE);
  wr(noc, REG_CNT_CTRL, v | ORI_NOC_CNT_CTRL_CLEAR);
  return ORI_NOC_OK;
}

int ori_noc_cnt_ctrl(ori_noc_t *noc, uint32_t *ctrl)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (ctrl == NULL) return ORI_NOC_EINVAL;
  *ctrl = rd(noc, REG_CNT_CTRL) & (ORI_NOC_CNT_CTRL_ENABLE | ORI_NOC_CNT_CTRL_FREEZE |
                                   ORI_NOC_CNT_CTRL_CLEAR);
  return ORI_NOC_OK;
}

int ori_noc_cnt_port(ori_noc_t *noc, uint32_t router, uint32_t port, ori_noc_port_cnt_t *c)
{
  const uint32_t base = ORI_NOC_CNT_PORT_BASE + ORI_NOC_CNT_PORT_STRIDE * port;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (c == NULL || !node_ok(noc, router) || port >= ORI_NOC_NUM_PORTS) return ORI_NOC_EINVAL;
  rc = ori_noc_node_read(noc, router, base + ORI_NOC_CNT_PORT_BUSY, &c->busy);
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_read(noc, router, base + ORI_NOC_CNT_PORT_FLITS, &c->flits);
  }
  if (rc == ORI_NOC_OK) {
    rc = ori_noc_node_read(noc, router, base + ORI_NOC_CNT_PORT_STALL, &c->stalls);
  }
  return rc;
}

int ori_noc_cnt_gated(ori_noc_t *noc, uint32_t router, uint32_t *cycles)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (cycles == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, ORI_NOC_CNT_GATED, cycles);
}

int ori_noc_cnt_ni(ori_noc_t *noc, uint32_t router, ori_noc_ni_cnt_t *c)
{
  uint32_t k;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (c == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  for (k = 0; rc == ORI_NOC_OK && k < ORI_NOC_NUM_CLASSES; k++) {
    rc = ori_noc_node_read(noc, router, ORI_NOC_CNT_NI_INJ + 4u * k, &c->inj[k]);
    if (rc == ORI_NOC_OK) {
      rc = ori_noc_node_read(noc, router, ORI_NOC_CNT_NI_EJ + 4u * k, &c->ej[k]);
    }
  }
  return rc;
}

int ori_noc_cnt_mi(ori_noc_t *noc, uint32_t router, ori_noc_mi_cnt_t *c)
{
  uint32_t *dst[6];
  uint32_t i;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (c == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  dst[0] = &c->rd_count;
  dst[1] = &c->rd_lat_sum;
  dst[2] = &c->rd_lat_max;
  dst[3] = &c->wr_count;
  dst[4] = &c->wr_lat_sum;
  dst[5] = &c->wr_lat_max;
  /* MI_RD_COUNT .. MI_WR_LAT_MAX are consecutive words from 0x880. */
  for (i = 0; rc == ORI_NOC_OK && i < 6u; i++) {
    rc = ori_noc_node_read(noc, router, ORI_NOC_CNT_MI_RD_COUNT + 4u * i, dst[i]);
  }
  return rc;
}

int ori_noc_mi_avg_latency(const ori_noc_mi_cnt_t *c, uint32_t *rd_avg, uint32_t *wr_avg)
{
  if (c == NULL) return ORI_NOC_EINVAL;
  if (rd_avg != NULL) *rd_avg = 0;
  if (wr_avg != NULL) *wr_avg = 0;
  if (c->rd_count == ORI_NOC_CNT_SATURATED || c->rd_lat_sum == ORI_NOC_CNT_SATURATED ||
      c->wr_count == ORI_NOC_CNT_SATURATED || c->wr_lat_sum == ORI_NOC_CNT_SATURATED) {
    return ORI_NOC_ESATURATED;
  }
  if (rd_avg != NULL && c->rd_count != 0) *rd_avg = c->rd_lat_sum / c->rd_count;
  if (wr_avg != NULL && c->wr_count != 0) *wr_avg = c->wr_lat_sum / c->wr_count;
  return ORI_NOC_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Quiesce, NI status                                                                          */
/* ------------------------------------------------------------------------------------------ */
static int ep_mask_ok(const ori_noc_t *noc, uint32_t mask)
{
  const uint32_t n = noc->fabric.num_ep;
  return n >= 32u || (mask >> n) == 0;
}

int ori_noc_quiesce_request(ori_noc_t *noc, uint32_t ep_mask)
{
  uint32_t v;
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!ep_mask_ok(noc, ep_mask)) return ORI_NOC_EINVAL;
  v = rd(noc, REG_QUIESCE_REQ) | ep_mask;
  return wr_verify(noc, REG_QUIESCE_REQ, v, 0xFFFFFFFFu);
}

int ori_noc_quiesce_release(ori_noc_t *noc, uint32_t ep_mask)
{
  uint32_t v;
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!ep_mask_ok(noc, ep_mask)) return ORI_NOC_EINVAL;
  v = rd(noc, REG_QUIESCE_REQ) & ~ep_mask;
  return wr_verify(noc, REG_QUIESCE_REQ, v, 0xFFFFFFFFu);
}

int ori_noc_quiesce_ack(ori_noc_t *noc, uint32_t *ack)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (ack == NULL) return ORI_NOC_EINVAL;
  *ack = rd(noc, REG_QUIESCE_ACK);
  return ORI_NOC_OK;
}

/* Poll QUIESCE_ACK until its mask bits all equal want (all ones or all zeros). */
static int quiesce_poll(ori_noc_t *noc, uint32_t ep_mask, uint32_t want, uint32_t polls,
                        uint32_t *ack)
{
  uint32_t v = 0;
  uint32_t i;
  uint32_t n;
  int done = 0;
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!ep_mask_ok(noc, ep_mask)) return ORI_NOC_EINVAL;
  n = bound(noc, polls);
  for (i = 0; i < n && !done; i++) {
    v = rd(noc, REG_QUIESCE_ACK);
    done = (v & ep_mask) == (want & ep_mask);
  }
  if (ack != NULL) *ack = v;
  if (!done) {
    noc->fail_node = 0;
    noc->fail_offset = REG_QUIESCE_ACK;
    noc->fail_status = 0;
    noc->fail_rdata = v;
    return ORI_NOC_ENOTREADY;
  }
  return ORI_NOC_OK;
}

int ori_noc_quiesce_wait(ori_noc_t *noc, uint32_t ep_mask, uint32_t polls, uint32_t *ack)
{
  return quiesce_poll(noc, ep_mask, 0xFFFFFFFFu, polls, ack);
}

int ori_noc_quiesce_wait_release(ori_noc_t *noc, uint32_t ep_mask, uint32_t polls,
                                 uint32_t *ack)
{
  return quiesce_poll(noc, ep_mask, 0u, polls, ack);
}

int ori_noc_ep_index(const ori_noc_t *noc, const uint8_t *ep_kind, uint32_t router)
{
  uint32_t r;
  int idx = 0;
  if (noc == NULL || !noc->initialized || ep_kind == NULL || router >= noc->fabric.num_routers) {
    return -1;
  }
  if (ep_kind[router] == ORI_NOC_EP_NONE || ep_kind[router] > ORI_NOC_EP_SI_AXI4_LITE) return -1;
  for (r = 0; r < router; r++) {
    if (ep_kind[r] > ORI_NOC_EP_SI_AXI4_LITE) return -1;
    if (ep_kind[r] != ORI_NOC_EP_NONE) idx++;
  }
  return idx;
}

int ori_noc_ni_status(ori_noc_t *noc, uint32_t router, uint32_t *status, uint32_t *fenced_cnt)
{
  uint32_t v = 0;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!node_ok(noc, router)) return ORI_NOC_EINVAL;
  if (status != NULL) {
    rc = ori_noc_node_read(noc, router, ORI_NOC_NI_STATUS, &v);
    if (rc != ORI_NOC_OK) return rc;
    *status = v;
  }
  if (fenced_cnt != NULL) rc = ori_noc_node_read(noc, router, ORI_NOC_NI_FENCED_CNT, fenced_cnt);
  return rc;
}

int ori_noc_si_fence_clear(ori_noc_t *noc, uint32_t router)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!node_ok(noc, router)) return ORI_NOC_EINVAL;
  return ori_noc_node_write(noc, router, ORI_NOC_NI_CTRL, ORI_NOC_NI_CTRL_FENCE_CLEAR);
}

/* ------------------------------------------------------------------------------------------ */
/* Timeouts                                                                                    */
/* ------------------------------------------------------------------------------------------ */
int ori_noc_timeout_set(ori_noc_t *noc, uint32_t mi_limit, uint32_t prescale,
                        uint32_t si_limit)
{
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (mi_limit > LIMIT16 || prescale > LIMIT16 || si_limit > LIMIT16) return ORI_NOC_EINVAL;
  rc = wr_verify(noc, REG_TIMEOUT_PRESCALE, prescale, LIMIT16);
  if (rc == ORI_NOC_OK) rc = wr_verify(noc, REG_TIMEOUT_LIMIT, mi_limit, LIMIT16);
  if (rc == ORI_NOC_OK) rc = wr_verify(noc, REG_SI_TIMEOUT_LIMIT, si_limit, LIMIT16);
  return rc;
}

int ori_noc_timeout_get(ori_noc_t *noc, uint32_t *mi_limit, uint32_t *prescale,
                        uint32_t *si_limit)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (mi_limit != NULL) *mi_limit = rd(noc, REG_TIMEOUT_LIMIT) & LIMIT16;
  if (prescale != NULL) *prescale = rd(noc, REG_TIMEOUT_PRESCALE) & LIMIT16;
  if (si_limit != NULL) *si_limit = rd(noc, REG_SI_TIMEOUT_LIMIT) & LIMIT16;
  return ORI_NOC_OK;
}
