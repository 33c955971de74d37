/* ori_noc_rel.c: interrupt service, error logs, error injection, performance counters,
 * quiesce and timeouts (reliability specification, "Error log node", "Summary chain and
 * interrupts", "Error injection"; register specification, global registers and the counter
 * node). The C driver document describes the API.
 *
 * Every node register is one access of the node register window (the raw accesses of
 * ori_noc_drv.c); a function that makes several ends them with one NODE_ERR check
 * (ori_noc_node_check), the interrupt service once per visited node, and uses none of the
 * values read when that check fails. Global registers are reached through the HAL. Every
 * wait is a poll loop bounded by a caller's count or by noc->poll_limit.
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
#define REG_ERR_GROUP ((uint32_t)offsetof(ori_regs_t, ERR_GROUP))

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

/* Raw node accesses of a sequence that ends with ori_noc_node_check. The arguments are
 * checked by the callers, so a raw access cannot fail here; its return code is kept. */
static int nrd(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t *value)
{
  return ori_noc_node_read_raw(noc, node, offset, value);
}

static int nwr(ori_noc_t *noc, uint32_t node, uint32_t offset, uint32_t value)
{
  return ori_noc_node_write_raw(noc, node, offset, value);
}

/* End of a raw sequence: the first error of the sequence, else the NODE_ERR check. */
static int ncheck(ori_noc_t *noc, int rc)
{
  return rc != ORI_NOC_OK ? rc : ori_noc_node_check(noc);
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

int ori_noc_err_group(ori_noc_t *noc, uint32_t *group)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (group == NULL) return ORI_NOC_EINVAL;
  *group = rd(noc, REG_ERR_GROUP);
  return ORI_NOC_OK;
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

static int link_port_ok(const ori_noc_t *noc, uint32_t router, uint32_t port)
{
  return node_ok(noc, router) && port < ORI_NOC_LOG_PORTS;
}

static int link_ready(ori_noc_t *noc)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  return noc->fabric.link_retry ? ORI_NOC_OK : ORI_NOC_ENOLINK;
}

static uint32_t link_cnt_off(uint32_t port, uint32_t kind)
{
  return ORI_NOC_LINK_CNT_BASE + ORI_NOC_LINK_CNT_PORT_STRIDE * port + 4u * kind;
}

/* Raw reads of a link log: LINK_STATUS, LINK_FAILED, LINK_CAP (when captured) and, with
 * ORI_NOC_LOG_COUNTERS, every link counter. The caller checks NODE_ERR. */
static int read_link(ori_noc_t *noc, uint32_t node, uint32_t flags, ori_noc_link_rec_t *rec)
{
  int rc;
  uint32_t p;
  uint32_t k;
  uint32_t v = 0;

  memset(rec, 0, sizeof(*rec));
  rc = nrd(noc, node, ORI_NOC_LINK_STATUS, &rec->status);
  if (rc == ORI_NOC_OK) rc = nrd(noc, node, ORI_NOC_LINK_FAILED, &rec->failed_raw);
  if (rc == ORI_NOC_OK && (rec->status & ORI_NOC_LINK_STATUS_CAPTURED) != 0) {
    rc = nrd(noc, node, ORI_NOC_LINK_CAP, &rec->cap_raw);
  }
  if (rc != ORI_NOC_OK) return rc;
  rec->captured = (rec->status & ORI_NOC_LINK_STATUS_CAPTURED) != 0;
  rec->overflow = (rec->status & ORI_NOC_LINK_STATUS_OVERFLOW) != 0;
  rec->cnt_overflow = (rec->status & ORI_NOC_LINK_STATUS_CNT_OVERFLOW) != 0;
  rec->failed = (rec->status & ORI_NOC_LINK_STATUS_FAILED) != 0;
  rec->kind = (uint8_t)(rec->cap_raw & 0x7u);
  rec->port = (uint8_t)((rec->cap_raw >> 4) & 0x7u);
  rec->exp_seq = (uint8_t)((rec->cap_raw >> 16) & 0xFFu);
  rec->rcv_seq = (uint8_t)((rec->cap_raw >> 24) & 0xFFu);
  if ((flags & ORI_NOC_LOG_COUNTERS) == 0) return ORI_NOC_OK;
  for (p = 0; p < ORI_NOC_LOG_PORTS; p++) {
    for (k = 0; k < ORI_NOC_LINK_CNT_KINDS; k++) {
      rc = nrd(noc, node, link_cnt_off(p, k), &v);
      if (rc != ORI_NOC_OK) return rc;
      rec->cnt[p][k] = (uint16_t)v;
    }
  }
  rec->has_counts = 1;
  return ORI_NOC_OK;
}

/* Clear exactly the LINK_STATUS bits read (and the counters). The caller checks NODE_ERR. */
static int clear_link(ori_noc_t *noc, uint32_t node, uint32_t flags, uint32_t status)
{
  int rc = ORI_NOC_OK;
  if ((status & ORI_NOC_LINK_STATUS_W1C) != 0) {
    rc = nwr(noc, node, ORI_NOC_LINK_STATUS, status & ORI_NOC_LINK_STATUS_W1C);
  }
  if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_CLEAR_COUNTERS) != 0) {
    rc = nwr(noc, node, ORI_NOC_LINK_CLEAR, ORI_NOC_LINK_CLEAR_COUNTERS);
  }
  return rc;
}

/* Raw reads of one node's log for the ERR_STATUS value `status` already read: the capture
 * (when one is held), with ORI_NOC_LOG_COUNTERS every counter, and the link log when
 * ERR_STATUS.link is set. The caller checks NODE_ERR. */
static int read_log(ori_noc_t *noc, uint32_t node, uint32_t status, uint32_t flags,
                    ori_noc_err_rec_t *rec)
{
  int rc = ORI_NOC_OK;
  uint32_t p;
  uint32_t k;
  uint32_t v = 0;

  memset(rec, 0, sizeof(*rec));
  rec->node = node;
  rec->status = status;
  rec->captured = (status & ORI_NOC_ERR_STATUS_CAPTURED) != 0;
  rec->overflow = (status & ORI_NOC_ERR_STATUS_OVERFLOW) != 0;
  rec->cnt_overflow = (status & ORI_NOC_ERR_STATUS_CNT_OVERFLOW) != 0;
  rec->timeout = (status & ORI_NOC_ERR_STATUS_TIMEOUT) != 0;
  if (rec->captured) {
    rc = nrd(noc, node, ORI_NOC_ERR_CAP_KIND, &rec->cap_kind_raw);
    if (rc == ORI_NOC_OK) rc = nrd(noc, node, ORI_NOC_ERR_CAP_INFO, &rec->cap_info_raw);
    if (rc == ORI_NOC_OK) rc = nrd(noc, node, ORI_NOC_ERR_CAP_NI, &rec->cap_ni_raw);
    if (rc != ORI_NOC_OK) return rc;
    rec->kind = (uint8_t)(rec->cap_kind_raw & 0x7u);
    rec->port = (uint8_t)((rec->cap_kind_raw >> 4) & 0x7u);
    rec->vc = (uint8_t)((rec->cap_kind_raw >> 8) & 0x7u); /* physical VC, [10:8] */
    rec->syndrome = (uint8_t)(rec->cap_info_raw & 0xFFu);
    rec->src = (uint8_t)((rec->cap_info_raw >> 16) & 0x1Fu);
    rec->dst = (uint8_t)((rec->cap_info_raw >> 24) & 0x1Fu);
    rec->ni_evt = (uint16_t)(rec->cap_ni_raw & 0x3FFu);
  }
  if ((flags & ORI_NOC_LOG_COUNTERS) != 0) {
    for (p = 0; p < ORI_NOC_LOG_PORTS; p++) {
      for (k = 0; k < ORI_NOC_ERR_KINDS; k++) {
        rc = nrd(noc, node,
                 ORI_NOC_ERR_CNT_BASE + ORI_NOC_ERR_CNT_PORT_STRIDE * p + 4u * k, &v);
        if (rc != ORI_NOC_OK) return rc;
        rec->cnt[p][k] = (uint16_t)v;
      }
    }
    for (k = 0; k < ORI_NOC_NI_EVT_KINDS; k++) {
      rc = nrd(noc, node, ORI_NOC_NI_EVT_CNT_OFF(k), &v);
      if (rc != ORI_NOC_OK) return rc;
      rec->ni_cnt[k] = (uint16_t)v;
    }
    rec->has_counts = 1;
  }
  if ((status & ORI_NOC_ERR_STATUS_LINK) != 0 && noc->fabric.link_retry) {
    rc = read_link(noc, node, flags, &rec->link);
    if (rc == ORI_NOC_OK) rec->has_link = 1;
  }
  return rc;
}

/* Clear what a read of one node's log found: the link log first (ERR_STATUS.link mirrors
 * it), then exactly the ERR_STATUS bits read, then the counters when asked. The caller checks
 * NODE_ERR. */
static int clear_log(ori_noc_t *noc, const ori_noc_err_rec_t *rec, uint32_t flags)
{
  int rc = ORI_NOC_OK;
  const uint32_t node = rec->node;
  if (rec->has_link) rc = clear_link(noc, node, flags, rec->link.status);
  if (rc == ORI_NOC_OK && (rec->status & ORI_NOC_ERR_STATUS_W1C) != 0) {
    rc = nwr(noc, node, ORI_NOC_ERR_STATUS, rec->status & ORI_NOC_ERR_STATUS_W1C);
  }
  if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_CLEAR_COUNTERS) != 0) {
    rc = nwr(noc, node, ORI_NOC_ERR_CLEAR, ORI_NOC_ERR_CLEAR_COUNTERS);
  }
  return rc;
}

/* One node: ERR_STATUS, the log, the clear (unless ORI_NOC_LOG_NO_CLEAR), one check. A node
 * whose ERR_STATUS reads zero gets a record with status 0 and no further access. */
static int visit_node(ori_noc_t *noc, uint32_t node, uint32_t flags, ori_noc_err_rec_t *rec)
{
  uint32_t status = 0;
  int rc = nrd(noc, node, ORI_NOC_ERR_STATUS, &status);
  if (rc == ORI_NOC_OK) rc = read_log(noc, node, status, flags, rec);
  if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_NO_CLEAR) == 0) rc = clear_log(noc, rec, flags);
  return ncheck(noc, rc);
}

int ori_noc_errlog_clear(ori_noc_t *noc, uint32_t node, uint32_t what)
{
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!node_ok(noc, node) || what == 0 ||
      (what & ~(ORI_NOC_ERR_CLEAR_FLAGS | ORI_NOC_ERR_CLEAR_COUNTERS)) != 0) {
    return ORI_NOC_EINVAL;
  }
  if ((what & ORI_NOC_ERR_CLEAR_FLAGS) != 0) {
    rc = nwr(noc, node, ORI_NOC_ERR_STATUS, ORI_NOC_ERR_STATUS_W1C);
  }
  if (rc == ORI_NOC_OK && (what & ORI_NOC_ERR_CLEAR_COUNTERS) != 0) {
    rc = nwr(noc, node, ORI_NOC_ERR_CLEAR, ORI_NOC_ERR_CLEAR_COUNTERS);
  }
  return ncheck(noc, rc);
}

int ori_noc_errlog_read(ori_noc_t *noc, uint32_t node, uint32_t flags, ori_noc_err_rec_t *rec)
{
  const int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (rec == NULL || !node_ok(noc, node)) return ORI_NOC_EINVAL;
  return visit_node(noc, node, flags, rec);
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
  return ori_noc_node_read(noc, node, ORI_NOC_NI_EVT_CNT_OFF(evt), count);
}

int ori_noc_irq_service(ori_noc_t *noc, uint32_t flags, ori_noc_err_rec_t *recs,
                        uint32_t max_recs, ori_noc_irq_result_t *res)
{
  const uint32_t all_nodes =
      noc != NULL && noc->fabric.num_routers < 32u ? (1u << noc->fabric.num_routers) - 1u
                                                    : 0xFFFFFFFFu;
  uint32_t pass;
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (res == NULL || (recs == NULL && max_recs != 0)) return ORI_NOC_EINVAL;
  memset(res, 0, sizeof(*res));
  res->irq_status = rd(noc, REG_IRQ_STATUS) & IRQ_MASK;
  if (res->irq_status == 0 && (flags & ORI_NOC_LOG_ALL_NODES) == 0) return ORI_NOC_OK;

  for (pass = 0; pass < ORI_NOC_IRQ_PASSES; pass++) {
    const uint32_t group = (flags & ORI_NOC_LOG_ALL_NODES) != 0
                               ? all_nodes
                               : rd(noc, REG_ERR_GROUP) & all_nodes;
    uint32_t node;
    if (pass == 0) res->group = group;
    res->passes++;
    for (node = 0; node < noc->fabric.num_routers; node++) {
      ori_noc_err_rec_t tmp;
      ori_noc_err_rec_t *rec;
      uint32_t status = 0;
      if ((group & (1u << node)) == 0) continue;
      if (res->num_recs >= max_recs) {
        /* No room: read the status only, so the node is counted pending and left as it is. */
        rc = ncheck(noc, nrd(noc, node, ORI_NOC_ERR_STATUS, &status));
        if (rc != ORI_NOC_OK) return rc;
        res->nodes_read++;
        if (status != 0) res->pending++;
        continue;
      }
      rec = &recs[res->num_recs];
      rc = visit_node(noc, node, flags, &tmp);
      if (rc != ORI_NOC_OK) return rc;
      res->nodes_read++;
      if (tmp.status == 0) continue;
      *rec = tmp;
      res->num_recs++;
      if (tmp.has_link) {
        res->link_recs++;
        if (tmp.link.captured) res->link_captures++;
        if (tmp.link.failed) res->link_failed |= 1u << node;
      }
    }
    res->irq_status_after = rd(noc, REG_IRQ_STATUS) & IRQ_MASK;
    if (res->irq_status_after == 0 || res->pending != 0 || (flags & ORI_NOC_LOG_NO_CLEAR) != 0 ||
        (flags & ORI_NOC_LOG_ALL_NODES) != 0) {
      break;
    }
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
  uint32_t back[1u + ORI_NOC_INJ_PL_WORDS];
  int rc = ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  memset(back, 0, sizeof(back));
  if (inj == NULL || !node_ok(noc, router) || inj->port >= ORI_NOC_LOG_PORTS || inj->vc > 3u ||
      inj->every > 1u || inj->site > 1u) {
    return ORI_NOC_EINVAL;
  }
  rc = ori_noc_codeword_widths(&noc->fabric, &hdr_w, &pl_w);
  if (rc != ORI_NOC_OK) return rc;
  if (beyond(&inj->hdr_mask, 1, hdr_w) || beyond(inj->pl_mask, ORI_NOC_INJ_PL_WORDS, pl_w)) {
    return ORI_NOC_EINVAL;
  }
  /* Disarmed while the masks change, so no flit sees half-written masks. */
  rc = nwr(noc, router, inj_off(inj->port, ORI_NOC_INJ_CTRL), 0);
  if (rc == ORI_NOC_OK) {
    rc = nwr(noc, router, inj_off(inj->port, ORI_NOC_INJ_HDR_MASK), inj->hdr_mask);
  }
  for (w = 0; rc == ORI_NOC_OK && w < ORI_NOC_INJ_PL_WORDS; w++) {
    rc = nwr(noc, router, inj_off(inj->port, ORI_NOC_INJ_PL_MASK0 + 4u * w), inj->pl_mask[w]);
  }
  /* Read-back of the masks before arming (an absent port reads zero); compared only after
   * the NODE_ERR check, so a failed read is reported as such. */
  if (rc == ORI_NOC_OK) {
    rc = nrd(noc, router, inj_off(inj->port, ORI_NOC_INJ_HDR_MASK), &back[0]);
  }
  for (w = 0; rc == ORI_NOC_OK && w < ORI_NOC_INJ_PL_WORDS; w++) {
    rc = nrd(noc, router, inj_off(inj->port, ORI_NOC_INJ_PL_MASK0 + 4u * w), &back[1u + w]);
  }
  rc = ncheck(noc, rc);
  if (rc != ORI_NOC_OK) return rc;
  for (w = 0; w <= ORI_NOC_INJ_PL_WORDS; w++) {
    const uint32_t want = w == 0 ? inj->hdr_mask : inj->pl_mask[w - 1u];
    if (back[w] != want) {
      noc->fail_node = router;
      noc->fail_offset = inj_off(inj->port, ORI_NOC_INJ_HDR_MASK + 4u * w);
      noc->fail_status = 0;
      noc->fail_addr = 0;
      noc->fail_rdata = back[w];
      return ORI_NOC_EVERIFY;
    }
  }
  return ori_noc_node_write(noc, router, inj_off(inj->port, ORI_NOC_INJ_CTRL),
                            ORI_NOC_INJ_CTRL_ARM | (inj->every ? ORI_NOC_INJ_CTRL_EVERY : 0u) |
                                (inj->vc << ORI_NOC_INJ_CTRL_VC_BP) |
                                (inj->site ? ORI_NOC_INJ_CTRL_SITE : 0u));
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
/* Link layer                                                                                  */
/* ------------------------------------------------------------------------------------------ */
static uint32_t link_inj_off(uint32_t port, uint32_t reg)
{
  return ORI_NOC_LINK_INJ_BASE + ORI_NOC_LINK_INJ_PORT_STRIDE * port + reg;
}

static uint32_t link_mode_bits(uint32_t mode, uint32_t arm, uint32_t every)
{
  if (mode == ORI_NOC_LINK_INJ_ONCE) return arm;
  if (mode == ORI_NOC_LINK_INJ_EVERY) return arm | every;
  return 0;
}

int ori_noc_link_inject_arm(ori_noc_t *noc, uint32_t router, const ori_noc_link_inj_t *inj)
{
  uint32_t fwd = 0;
  uint32_t bwd = 0;
  uint32_t ctrl;
  int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (inj == NULL || !link_port_ok(noc, router, inj->port) ||
      inj->fwd_mode > ORI_NOC_LINK_INJ_EVERY || inj->bwd_mode > ORI_NOC_LINK_INJ_EVERY) {
    return ORI_NOC_EINVAL;
  }
  /* Disarmed while the masks change. */
  rc = nwr(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_CTRL), 0);
  if (rc == ORI_NOC_OK) {
    rc = nwr(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_FWD), inj->fwd_mask);
  }
  if (rc == ORI_NOC_OK) {
    rc = nwr(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_BWD), inj->bwd_mask);
  }
  if (rc == ORI_NOC_OK) rc = nrd(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_FWD), &fwd);
  if (rc == ORI_NOC_OK) rc = nrd(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_BWD), &bwd);
  rc = ncheck(noc, rc);
  if (rc != ORI_NOC_OK) return rc;
  if (fwd != inj->fwd_mask || bwd != inj->bwd_mask) {
    noc->fail_node = router;
    noc->fail_offset = link_inj_off(inj->port, fwd != inj->fwd_mask ? ORI_NOC_LINK_INJ_FWD
                                                                    : ORI_NOC_LINK_INJ_BWD);
    noc->fail_status = 0;
    noc->fail_addr = 0;
    noc->fail_rdata = fwd != inj->fwd_mask ? fwd : bwd;
    return ORI_NOC_EVERIFY;
  }
  ctrl = link_mode_bits(inj->fwd_mode, ORI_NOC_LINK_INJ_FWD_ARM, ORI_NOC_LINK_INJ_FWD_EVERY) |
         link_mode_bits(inj->bwd_mode, ORI_NOC_LINK_INJ_BWD_ARM, ORI_NOC_LINK_INJ_BWD_EVERY);
  return ori_noc_node_write(noc, router, link_inj_off(inj->port, ORI_NOC_LINK_INJ_CTRL), ctrl);
}

int ori_noc_link_inject_disarm(ori_noc_t *noc, uint32_t router, uint32_t port)
{
  const int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (!link_port_ok(noc, router, port)) return ORI_NOC_EINVAL;
  return ori_noc_node_write(noc, router, link_inj_off(port, ORI_NOC_LINK_INJ_CTRL), 0);
}

int ori_noc_link_inject_ctrl(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t *ctrl)
{
  const int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (ctrl == NULL || !link_port_ok(noc, router, port)) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, link_inj_off(port, ORI_NOC_LINK_INJ_CTRL), ctrl);
}

int ori_noc_link_inject_wait_fired(ori_noc_t *noc, uint32_t router, uint32_t port,
                                   uint32_t polls, uint32_t *ctrl)
{
  const uint32_t arms = ORI_NOC_LINK_INJ_FWD_ARM | ORI_NOC_LINK_INJ_BWD_ARM;
  uint32_t v = 0;
  uint32_t i;
  uint32_t n;
  int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  n = bound(noc, polls);
  for (i = 0; i < n; i++) {
    rc = ori_noc_link_inject_ctrl(noc, router, port, &v);
    if (rc != ORI_NOC_OK) return rc;
    if ((v & arms) == 0) break;
  }
  if (ctrl != NULL) *ctrl = v;
  return (v & arms) ? ORI_NOC_ENOTREADY : ORI_NOC_OK;
}

int ori_noc_link_log_read(ori_noc_t *noc, uint32_t router, uint32_t flags,
                          ori_noc_link_rec_t *rec)
{
  int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (rec == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  rc = read_link(noc, router, flags, rec);
  if (rc == ORI_NOC_OK && (flags & ORI_NOC_LOG_NO_CLEAR) == 0) {
    rc = clear_link(noc, router, flags, rec->status);
  }
  return ncheck(noc, rc);
}

int ori_noc_link_count(ori_noc_t *noc, uint32_t router, uint32_t port, uint32_t kind,
                       uint32_t *count)
{
  const int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (count == NULL || !link_port_ok(noc, router, port) || kind >= ORI_NOC_LINK_CNT_KINDS) {
    return ORI_NOC_EINVAL;
  }
  return ori_noc_node_read(noc, router, link_cnt_off(port, kind), count);
}

int ori_noc_link_port_counts(ori_noc_t *noc, uint32_t router, uint32_t port,
                             ori_noc_link_cnt_t *c)
{
  uint32_t *dst[ORI_NOC_LINK_CNT_KINDS];
  uint32_t failed = 0;
  uint32_t k;
  int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (c == NULL || !link_port_ok(noc, router, port)) return ORI_NOC_EINVAL;
  dst[ORI_NOC_LINK_CNT_CTRL] = &c->ctrl;
  dst[ORI_NOC_LINK_CNT_SEQ] = &c->seq;
  dst[ORI_NOC_LINK_CNT_HDR] = &c->hdr;
  dst[ORI_NOC_LINK_CNT_PL] = &c->pl;
  dst[ORI_NOC_LINK_CNT_BWD] = &c->bwd;
  dst[ORI_NOC_LINK_CNT_RETRY] = &c->retry;
  dst[ORI_NOC_LINK_CNT_REPLAY] = &c->replay;
  for (k = 0; rc == ORI_NOC_OK && k < ORI_NOC_LINK_CNT_KINDS; k++) {
    rc = nrd(noc, router, link_cnt_off(port, k), dst[k]);
  }
  if (rc == ORI_NOC_OK) rc = nrd(noc, router, ORI_NOC_LINK_FAILED, &failed);
  c->failed = (failed >> port) & 1u;
  return ncheck(noc, rc);
}

int ori_noc_link_failed(ori_noc_t *noc, uint32_t router, uint32_t *failed)
{
  const int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (failed == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, ORI_NOC_LINK_FAILED, failed);
}

int ori_noc_link_status(ori_noc_t *noc, uint32_t router, uint32_t *status)
{
  const int rc = link_ready(noc);
  if (rc != ORI_NOC_OK) return rc;
  if (status == NULL || !node_ok(noc, router)) return ORI_NOC_EINVAL;
  return ori_noc_node_read(noc, router, ORI_NOC_LINK_STATUS, status);
}

int ori_noc_link_layout(const ori_noc_fabric_t *fabric, ori_noc_link_layout_t *layout)
{
  if (fabric == NULL || layout == NULL || fabric->vc_depth == 0) return ORI_NOC_EINVAL;
  /* Physical VCs: two per class on the torus (dateline VCs), one elsewhere. */
  layout->num_vc = ORI_NOC_NUM_CLASSES * ((fabric->topo == ORI_NOC_TOPO_TORUS) ? 2u : 1u);
  layout->seq_w = ORI_NOC_LINK_SEQ_W;
  layout->cred_w = clog2(fabric->vc_depth + 1u);
  /* {pre_pl, pre_hdr, gen, seq, valid}: link specification, "Link words". */
  layout->fwd_data_w = layout->num_vc + layout->seq_w + 3u;
  layout->fwd_w = layout->fwd_data_w + secded_chk_w(layout->fwd_data_w);
  layout->bwd_data_w = layout->num_vc * layout->cred_w + layout->seq_w + 2u;
  layout->bwd_w = layout->bwd_data_w + secded_chk_w(layout->bwd_data_w);
  return ORI_NOC_OK;
}

int ori_noc_link_field_mask(const ori_noc_fabric_t *fabric, uint32_t field, uint32_t vc,
                            uint32_t bits, uint32_t *mask)
{
  ori_noc_link_layout_t l;
  uint32_t lsb;
  uint32_t width;
  int rc;
  if (mask == NULL) return ORI_NOC_EINVAL;
  rc = ori_noc_link_layout(fabric, &l);
  if (rc != ORI_NOC_OK) return rc;
  if ((field == ORI_NOC_LINK_FWD_VALID || field == ORI_NOC_LINK_BWD_CREDIT) ? vc >= l.num_vc
                                                                           : vc != 0) {
    return ORI_NOC_EINVAL;
  }
  /* Positions of the link specification, "Link words". */
  switch (field) {
    case ORI_NOC_LINK_FWD_VALID: lsb = vc; width = 1; break;
    case ORI_NOC_LINK_FWD_SEQ: lsb = l.num_vc; width = l.seq_w; break;
    case ORI_NOC_LINK_FWD_GEN: lsb = l.num_vc + l.seq_w; width = 1; break;
    case ORI_NOC_LINK_FWD_CHK: lsb = l.fwd_data_w; width = l.fwd_w - l.fwd_data_w; break;
    case ORI_NOC_LINK_FWD_PRE_HDR: lsb = l.num_vc + l.seq_w + 1u; width = 1; break;
    case ORI_NOC_LINK_FWD_PRE_PL: lsb = l.num_vc + l.seq_w + 2u; width = 1; break;
    case ORI_NOC_LINK_BWD_CREDIT: lsb = vc * l.cred_w; width = l.cred_w; break;
    case ORI_NOC_LINK_BWD_ACK: lsb = l.num_vc * l.cred_w; width = l.seq_w; break;
    case ORI_NOC_LINK_BWD_NACK: lsb = l.num_vc * l.cred_w + l.seq_w; width = 1; break;
    case ORI_NOC_LINK_BWD_GEN: lsb = l.num_vc * l.cred_w + l.seq_w + 1u; width = 1; break;
    case ORI_NOC_LINK_BWD_CHK: lsb = l.bwd_data_w; width = l.bwd_w - l.bwd_data_w; break;
    default: return ORI_NOC_EINVAL;
  }
  if ((bits >> width) != 0) return ORI_NOC_EINVAL;
  *mask = bits << lsb;
  return ORI_NOC_OK;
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
  rc = nrd(noc, router, base + ORI_NOC_CNT_PORT_BUSY, &c->busy);
  if (rc == ORI_NOC_OK) rc = nrd(noc, router, base + ORI_NOC_CNT_PORT_FLITS, &c->flits);
  if (rc == ORI_NOC_OK) rc = nrd(noc, router, base + ORI_NOC_CNT_PORT_STALL, &c->stalls);
  return ncheck(noc, rc);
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
    rc = nrd(noc, router, ORI_NOC_CNT_NI_INJ + 4u * k, &c->inj[k]);
    if (rc == ORI_NOC_OK) rc = nrd(noc, router, ORI_NOC_CNT_NI_EJ + 4u * k, &c->ej[k]);
  }
  return ncheck(noc, rc);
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
    rc = nrd(noc, router, ORI_NOC_CNT_MI_RD_COUNT + 4u * i, dst[i]);
  }
  return ncheck(noc, rc);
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
  if (status != NULL) rc = nrd(noc, router, ORI_NOC_NI_STATUS, &v);
  if (rc == ORI_NOC_OK && fenced_cnt != NULL) {
    rc = nrd(noc, router, ORI_NOC_NI_FENCED_CNT, fenced_cnt);
  }
  rc = ncheck(noc, rc);
  if (rc != ORI_NOC_OK) return rc;
  if (status != NULL) *status = v;
  return ORI_NOC_OK;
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
