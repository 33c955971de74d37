/* ori_noc_rel_selftest.c: host test of the interrupt service, error-log, injection, counter,
 * quiesce and timeout functions against the register-level fake (ori_fake_regs.c).
 *
 * Expected values come from the specifications (reliability specification, "Error log node",
 * "Error injection"; register specification, global registers and counter node) as the fake
 * models them; the decoded record fields are checked against the events the test raised.
 * Prints one line per failed check and "N passed, N failed"; exit status 1 on any failure.
 */
#include <stdio.h>
#include <string.h>

#include "ori_fake_regs.h"
#include "ori_noc_drv.h"

static unsigned g_pass;
static unsigned g_fail;

static void check_eq(long got, long want, const char *what)
{
  if (got == want) {
    g_pass++;
  } else {
    g_fail++;
    printf("FAIL: %s (got %ld, expected %ld)\n", what, got, want);
  }
}
#define CHECK_EQ(got, want, what) check_eq((long)(got), (long)(want), (what))

static fake_t g_fake;
static ori_noc_t g_noc;

static void start(int hub)
{
  fake_init(&g_fake, hub);
  CHECK_EQ(ori_noc_init(&g_noc, &g_fake), ORI_NOC_OK, hub ? "init hub" : "init edge");
}

static void clean(const char *what)
{
  char buf[96];
  snprintf(buf, sizeof(buf), "%s: no access the driver must not make", what);
  CHECK_EQ(g_fake.violations, 0, buf);
  snprintf(buf, sizeof(buf), "%s: mapped global registers only", what);
  CHECK_EQ(g_fake.bad_register, 0, buf);
}

/* ------------------------------------------------------------------------------------------ */
static void test_state(void)
{
  ori_noc_t n;
  ori_noc_irq_result_t res;
  ori_noc_err_rec_t rec;
  ori_noc_port_cnt_t pc;
  uint32_t v;
  memset(&n, 0, sizeof(n));
  CHECK_EQ(ori_noc_irq_service(&n, 0, NULL, 0, &res), ORI_NOC_ESTATE, "service before init");
  CHECK_EQ(ori_noc_errlog_read(&n, 0, 0, &rec), ORI_NOC_ESTATE, "errlog before init");
  CHECK_EQ(ori_noc_cnt_port(&n, 0, 0, &pc), ORI_NOC_ESTATE, "counters before init");
  CHECK_EQ(ori_noc_quiesce_request(&n, 1), ORI_NOC_ESTATE, "quiesce before init");
  CHECK_EQ(ori_noc_timeout_get(&n, &v, NULL, NULL), ORI_NOC_ESTATE, "timeouts before init");
  CHECK_EQ(ori_noc_irq_status(NULL, &v), ORI_NOC_EINVAL, "null context");
}

static void test_global(void)
{
  uint32_t v = 0;
  start(1);
  CHECK_EQ(ori_noc_ctrl_get(&g_noc, &v), ORI_NOC_OK, "ctrl get");
  CHECK_EQ(v, 3, "CTRL resets to clkgate_en and err_report_en");
  CHECK_EQ(ori_noc_ctrl_set(&g_noc, ORI_NOC_CTRL_ERR_REPORT_EN), ORI_NOC_OK, "ctrl set");
  CHECK_EQ(g_fake.ctrl, 2, "CTRL written");
  CHECK_EQ(ori_noc_ctrl_set(&g_noc, 4), ORI_NOC_EINVAL, "ctrl bit 2");
  CHECK_EQ(ori_noc_irq_enable(&g_noc, 3), ORI_NOC_OK, "irq enable");
  CHECK_EQ(g_fake.irq_enable, 3, "IRQ_ENABLE written");
  CHECK_EQ(ori_noc_irq_test(&g_noc, ORI_NOC_IRQ_TIMEOUT), ORI_NOC_OK, "irq test");
  CHECK_EQ(g_fake.irq_test, 2, "IRQ_TEST written");
  CHECK_EQ(ori_noc_irq_enable(&g_noc, 8), ORI_NOC_EINVAL, "irq enable bit 3");
  CHECK_EQ(ori_noc_irq_test(&g_noc, 4), ORI_NOC_EINVAL, "irq test bit 2");
  CHECK_EQ(ori_noc_irq_status(&g_noc, &v), ORI_NOC_OK, "irq status");
  CHECK_EQ(v, 0, "no interrupt pending");
  CHECK_EQ(ori_noc_irq_status(&g_noc, NULL), ORI_NOC_EINVAL, "irq status null");

  CHECK_EQ(ori_noc_timeout_get(&g_noc, &v, NULL, NULL), ORI_NOC_OK, "timeout get");
  CHECK_EQ(v, 1024, "TIMEOUT_LIMIT reset value");
  CHECK_EQ(ori_noc_timeout_get(&g_noc, NULL, NULL, &v), ORI_NOC_OK, "SI timeout get");
  CHECK_EQ(v, 512, "SI_TIMEOUT_LIMIT reset value");
  CHECK_EQ(ori_noc_timeout_set(&g_noc, 100, 7, 50), ORI_NOC_OK, "timeout set");
  CHECK_EQ(g_fake.timeout_limit, 100, "TIMEOUT_LIMIT written");
  CHECK_EQ(g_fake.prescale, 7, "TIMEOUT_PRESCALE written");
  CHECK_EQ(g_fake.si_timeout_limit, 50, "SI_TIMEOUT_LIMIT written");
  CHECK_EQ(ori_noc_timeout_set(&g_noc, 0x10000, 7, 50), ORI_NOC_EINVAL, "MI limit 17 bits");
  CHECK_EQ(ori_noc_timeout_set(&g_noc, 1, 0x10000, 50), ORI_NOC_EINVAL, "prescale 17 bits");
  CHECK_EQ(ori_noc_timeout_set(&g_noc, 1, 1, 0x10000), ORI_NOC_EINVAL, "SI limit 17 bits");
  CHECK_EQ(g_fake.timeout_limit, 100, "nothing written on a bad argument");
  CHECK_EQ(ori_noc_timeout_set(&g_noc, 0, 0xFFFF, 0), ORI_NOC_OK, "timeouts off, prescale max");
  {
    uint32_t a = 9;
    uint32_t b = 9;
    uint32_t c = 9;
    CHECK_EQ(ori_noc_timeout_get(&g_noc, &a, &b, &c), ORI_NOC_OK, "timeout get all");
    CHECK_EQ(a + c, 0, "limits read 0");
    CHECK_EQ(b, 0xFFFF, "prescale reads 0xFFFF");
  }
  clean("global registers");
}

/* ------------------------------------------------------------------------------------------ */
static void test_errlog(void)
{
  ori_noc_err_rec_t rec;
  uint32_t v = 0;
  start(1);
  /* Router 5 (hub): a corrected header at West (counted only), an uncorrectable payload at
   * North (captured), then a route error (overflow). */
  fake_err_event(&g_fake, 5, 4, ORI_NOC_ERR_HDR_CORR, 1, 0x03, 2, 6);
  fake_err_event(&g_fake, 5, 1, ORI_NOC_ERR_PL_UNCORR, 2, 0x5A, 7, 1);
  fake_err_event(&g_fake, 5, 0, ORI_NOC_ERR_ROUTE, 0, 0, 5, 4);
  CHECK_EQ(ori_noc_errlog_read(&g_noc, 5, ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_NO_CLEAR, &rec),
           ORI_NOC_OK, "errlog read, no clear");
  CHECK_EQ(rec.node, 5, "record node");
  CHECK_EQ(rec.captured, 1, "captured");
  CHECK_EQ(rec.overflow, 1, "overflow after the second capturing event");
  CHECK_EQ(rec.timeout, 0, "no timeout flag");
  CHECK_EQ(rec.kind, ORI_NOC_ERR_PL_UNCORR, "first capturing event's kind");
  CHECK_EQ(rec.port, 1, "captured port");
  CHECK_EQ(rec.vc, 2, "captured VC");
  CHECK_EQ(rec.syndrome, 0x5A, "captured syndrome");
  CHECK_EQ(rec.src, 7, "captured SrcID");
  CHECK_EQ(rec.dst, 1, "captured DestID");
  CHECK_EQ(rec.has_counts, 1, "counters read");
  CHECK_EQ(rec.cnt[4][0], 1, "header corrected counted at West");
  CHECK_EQ(rec.cnt[1][3], 1, "payload uncorrectable counted at North");
  CHECK_EQ(rec.cnt[0][4], 1, "route error counted at Local");
  CHECK_EQ(rec.cnt[2][0], 0, "no count at East");
  CHECK_EQ(g_fake.node[5].cap_valid, 1, "NO_CLEAR left the capture");
  CHECK_EQ(ori_noc_err_count(&g_noc, 5, 4, 0, &v), ORI_NOC_OK, "err count");
  CHECK_EQ(v, 1, "err count value");
  CHECK_EQ(ori_noc_err_count(&g_noc, 5, 6, 0, &v), ORI_NOC_EINVAL, "err count port 6");
  CHECK_EQ(ori_noc_err_count(&g_noc, 5, 0, 6, &v), ORI_NOC_EINVAL, "err count kind 6");
  CHECK_EQ(ori_noc_err_count(&g_noc, 8, 0, 0, &v), ORI_NOC_EINVAL, "err count node 8");

  CHECK_EQ(ori_noc_errlog_read(&g_noc, 5, 0, &rec), ORI_NOC_OK, "errlog read and clear");
  CHECK_EQ(rec.has_counts, 0, "no counters without the flag");
  CHECK_EQ(g_fake.node[5].cap_valid + g_fake.node[5].overflow, 0, "capture cleared");
  CHECK_EQ(g_fake.node[5].status_clear_writes, 1, "one write-1-to-clear of ERR_STATUS");
  CHECK_EQ(g_fake.node[5].err_clear_writes, 0, "ERR_CLEAR not written for the flags");
  CHECK_EQ(g_fake.node[5].cnt[1][3], 1, "counters kept by a capture clear");
  CHECK_EQ(ori_noc_errlog_read(&g_noc, 5, 0, &rec), ORI_NOC_OK, "errlog read, empty");
  CHECK_EQ(rec.captured + rec.kind + rec.syndrome + rec.src, 0, "empty record is zero");
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 5, ORI_NOC_ERR_CLEAR_COUNTERS), ORI_NOC_OK,
           "clear counters");
  CHECK_EQ(g_fake.node[5].cnt[1][3], 0, "counters cleared");
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 5, 0), ORI_NOC_EINVAL, "clear nothing");
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 5, 4), ORI_NOC_EINVAL, "clear bit 2");
  /* ORI_NOC_ERR_CLEAR_FLAGS clears every flag, read or not (0xF written to ERR_STATUS). */
  fake_err_event(&g_fake, 5, 1, ORI_NOC_ERR_PL_UNCORR, 2, 0x5A, 7, 1);
  fake_ni_event(&g_fake, 5, 1u << ORI_NOC_NI_EVT_TIMEOUT);
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 5, ORI_NOC_ERR_CLEAR_FLAGS), ORI_NOC_OK, "clear flags");
  CHECK_EQ(g_fake.node[5].cap_valid + g_fake.node[5].overflow + g_fake.node[5].timeout_flag, 0,
           "every flag cleared");
  CHECK_EQ(g_fake.node[5].cnt[1][3], 1, "counters kept by a flag clear");
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 5, ORI_NOC_ERR_CLEAR_COUNTERS), ORI_NOC_OK,
           "clear counters again");
  CHECK_EQ(ori_noc_errlog_read(&g_noc, 5, 0, NULL), ORI_NOC_EINVAL, "errlog null record");

  /* NI events at the SI of router 7: decerr counts only; sub_timeout captures as kind 7 and
   * raises the timeout flag. */
  fake_ni_event(&g_fake, 7, 1u << ORI_NOC_NI_EVT_DECERR);
  CHECK_EQ(g_fake.node[7].cap_valid, 0, "decerr does not capture");
  fake_ni_event(&g_fake, 7, (1u << ORI_NOC_NI_EVT_SUB_TIMEOUT) | (1u << ORI_NOC_NI_EVT_DECERR));
  CHECK_EQ(ori_noc_errlog_read(&g_noc, 7, ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_CLEAR_COUNTERS,
                               &rec),
           ORI_NOC_OK, "errlog read of an NI event");
  CHECK_EQ(rec.kind, ORI_NOC_ERR_NI, "NI capture kind 7");
  CHECK_EQ(rec.port, ORI_NOC_LOG_PORT_NI, "NI capture port 5");
  CHECK_EQ(rec.ni_evt, 1u << ORI_NOC_NI_EVT_SUB_TIMEOUT, "capturing NI bits, decerr masked");
  CHECK_EQ(rec.timeout, 1, "sub_timeout sets the timeout flag");
  CHECK_EQ(rec.ni_cnt[ORI_NOC_NI_EVT_DECERR], 2, "decerr counted twice");
  CHECK_EQ(rec.ni_cnt[ORI_NOC_NI_EVT_SUB_TIMEOUT], 1, "sub_timeout counted");
  CHECK_EQ(g_fake.node[7].ni_cnt[ORI_NOC_NI_EVT_DECERR], 0, "NI counters cleared");
  CHECK_EQ(g_fake.node[7].timeout_flag, 0, "timeout flag cleared");
  CHECK_EQ(ori_noc_ni_evt_count(&g_noc, 7, ORI_NOC_NI_EVT_KINDS, &v), ORI_NOC_EINVAL,
           "NI event out of range");
  /* The AXI5 events: counted at 0x3C0 and 0x3C4, capture as kind 7 with bits 8 and 9. */
  fake_ni_event(&g_fake, 7, (1u << ORI_NOC_NI_EVT_DATA_CHK) | (1u << ORI_NOC_NI_EVT_ADDR_CHK));
  fake_ni_event(&g_fake, 7, 1u << ORI_NOC_NI_EVT_DATA_CHK);
  CHECK_EQ(ori_noc_ni_evt_count(&g_noc, 7, ORI_NOC_NI_EVT_DATA_CHK, &v), ORI_NOC_OK,
           "data_chk count read");
  CHECK_EQ(v, 2, "data_chk counted twice");
  CHECK_EQ(ori_noc_ni_evt_count(&g_noc, 7, ORI_NOC_NI_EVT_ADDR_CHK, &v), ORI_NOC_OK,
           "addr_chk count read");
  CHECK_EQ(v, 1, "addr_chk counted once");
  CHECK_EQ(ORI_NOC_NI_EVT_CNT_OFF(ORI_NOC_NI_EVT_ADDR_CHK), 0x3C4u, "addr_chk offset");
  CHECK_EQ(ori_noc_errlog_read(&g_noc, 7, ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_CLEAR_COUNTERS,
                               &rec),
           ORI_NOC_OK, "errlog read of an AXI5 event");
  CHECK_EQ(rec.kind, ORI_NOC_ERR_NI, "AXI5 capture kind 7");
  CHECK_EQ(rec.ni_evt, (1u << ORI_NOC_NI_EVT_DATA_CHK) | (1u << ORI_NOC_NI_EVT_ADDR_CHK),
           "AXI5 capture bits");
  CHECK_EQ(rec.ni_cnt[ORI_NOC_NI_EVT_DATA_CHK], 2, "data_chk in the record");
  CHECK_EQ(rec.ni_cnt[ORI_NOC_NI_EVT_ADDR_CHK], 1, "addr_chk in the record");
  fake_ni_event(&g_fake, 7, 1u << ORI_NOC_NI_EVT_LOST_RSP);
  CHECK_EQ(ori_noc_ni_evt_count(&g_noc, 7, ORI_NOC_NI_EVT_LOST_RSP, &v), ORI_NOC_OK,
           "NI event count");
  CHECK_EQ(v, 1, "lost_rsp counted at 0x2F8");
  clean("error logs");
}

/* ------------------------------------------------------------------------------------------ */
static void test_service(void)
{
  ori_noc_err_rec_t recs[4];
  ori_noc_irq_result_t res;
  unsigned acc;
  uint32_t r;
  start(1);

  acc = g_fake.node_accesses;
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service, quiet");
  CHECK_EQ(res.irq_status, 0, "service, quiet: status");
  CHECK_EQ(res.num_recs + res.nodes_read, 0, "service, quiet: no node read");
  CHECK_EQ(g_fake.node_accesses, acc, "service, quiet: no chain access");

  fake_err_event(&g_fake, 2, 2, ORI_NOC_ERR_HDR_UNCORR, 1, 0x11, 3, 6);
  fake_err_event(&g_fake, 6, 3, ORI_NOC_ERR_PL_CORR, 0, 0x07, 1, 6); /* counted only */
  fake_ni_event(&g_fake, 1, 1u << ORI_NOC_NI_EVT_TIMEOUT);
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service");
  CHECK_EQ(res.irq_status, 3, "service: error and timeout summary");
  CHECK_EQ(res.group, (1u << 1) | (1u << 2), "service: ERR_GROUP (node 6 counted only)");
  CHECK_EQ(res.nodes_read, 2, "service: the flagged nodes' status read only");
  CHECK_EQ(res.irq_status_after, 0, "service: IRQ_STATUS clear after the walk");
  CHECK_EQ(res.passes, 1, "service: one walk");
  CHECK_EQ(res.num_recs, 2, "service: two flagged nodes");
  CHECK_EQ(res.pending, 0, "service: none pending");
  CHECK_EQ(recs[0].node, 1, "first record: node 1 (walk order)");
  CHECK_EQ(recs[0].timeout, 1, "node 1 timeout flag");
  CHECK_EQ(recs[0].kind, ORI_NOC_ERR_NI, "node 1 NI capture");
  CHECK_EQ(recs[0].ni_evt, 1u << ORI_NOC_NI_EVT_TIMEOUT, "node 1 timeout bit");
  CHECK_EQ(recs[1].node, 2, "second record: node 2");
  CHECK_EQ(recs[1].kind, ORI_NOC_ERR_HDR_UNCORR, "node 2 kind");
  CHECK_EQ(recs[1].port, 2, "node 2 port");
  CHECK_EQ(recs[1].vc, 1, "node 2 VC");
  CHECK_EQ(recs[1].syndrome, 0x11, "node 2 syndrome");
  CHECK_EQ(recs[1].src, 3, "node 2 SrcID");
  CHECK_EQ(recs[1].dst, 6, "node 2 DestID");
  CHECK_EQ(g_fake.node[2].cap_valid, 0, "node 2 cleared");
  CHECK_EQ(g_fake.node[1].timeout_flag, 0, "node 1 cleared");
  CHECK_EQ(g_fake.node[6].err_clear_writes + g_fake.node[6].status_clear_writes, 0,
           "node 6 (corrected only, ERR_STATUS zero) not written");
  CHECK_EQ(g_fake.node[2].cnt[2][1], 1, "service keeps the counters");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service again");
  CHECK_EQ(res.irq_status + res.num_recs, 0, "interrupt gone after the service");

  /* More flagged nodes than records: the rest stay flagged for the next call. */
  for (r = 1; r < 8; r++) fake_err_event(&g_fake, r, 4, ORI_NOC_ERR_ROUTE, 2, 0, r, 0);
  fake_err_event(&g_fake, 0, 2, ORI_NOC_ERR_VC_MISMATCH, 1, 0, 1, 2);
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 3, &res), ORI_NOC_OK, "service, 3 records");
  CHECK_EQ(res.num_recs, 3, "three records");
  CHECK_EQ(res.pending, 4, "four nodes pending (router 6 has no West port: no event)");
  CHECK_EQ(recs[0].node * 100 + recs[1].node * 10 + recs[2].node, 12, "nodes 0, 1, 2");
  CHECK_EQ(recs[0].kind, ORI_NOC_ERR_VC_MISMATCH, "node 0 VC mismatch");
  CHECK_EQ(g_fake.node[3].cap_valid, 1, "node 3 left flagged");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service, rest");
  CHECK_EQ(res.num_recs, 4, "four more records");
  CHECK_EQ(res.pending, 0, "none pending");
  CHECK_EQ(recs[3].node, 7, "last record: node 7");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, NULL, 0, &res), ORI_NOC_OK, "service, no array");
  CHECK_EQ(res.irq_status, 0, "all serviced");

  /* Counters with the service; a counter that reached 0xFFFF sets the counter-overflow flag,
   * which raises the error interrupt and is serviced like any flag. */
  fake_err_event(&g_fake, 3, 0, ORI_NOC_ERR_PL_UNCORR, 0, 0x41, 3, 7);
  CHECK_EQ(ori_noc_irq_service(&g_noc, ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_CLEAR_COUNTERS, recs,
                               4, &res),
           ORI_NOC_OK, "service with counters");
  CHECK_EQ(res.num_recs, 1, "one record");
  CHECK_EQ(recs[0].cnt[0][3], 1, "record counts");
  CHECK_EQ(recs[0].cnt[4][4], 1, "earlier route count of node 3");
  CHECK_EQ(g_fake.node[3].cnt[0][3], 0, "counters cleared");
  g_fake.node[6].cnt[3][2] = 0xFFFEu;
  fake_err_event(&g_fake, 6, 3, ORI_NOC_ERR_PL_CORR, 0, 0x07, 1, 6);
  CHECK_EQ(g_fake.node[6].cnt_ovf, 1, "0xFFFF reached: counter overflow");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service, overflow only");
  CHECK_EQ(res.nodes_read, 1, "counter overflow: the node is flagged");
  CHECK_EQ(res.num_recs, 1, "counter-overflow node reported");
  CHECK_EQ(recs[0].cnt_overflow, 1, "counter-overflow flag in the record");
  CHECK_EQ(g_fake.node[6].cnt_ovf, 0, "counter-overflow flag cleared by the service");
  CHECK_EQ(g_fake.node[6].cnt[3][2], 0xFFFFu, "the counter stays saturated");
  fake_err_event(&g_fake, 6, 3, ORI_NOC_ERR_PL_CORR, 0, 0x07, 1, 6);
  CHECK_EQ(g_fake.node[6].cnt_ovf, 0, "an event at 0xFFFF does not set the flag again");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK,
           "service, saturated counter, flag clear");
  CHECK_EQ(res.irq_status + res.num_recs, 0, "a saturated counter raised the interrupt once");
  g_fake.node[6].cnt[3][0] = 0xFFFEu;
  fake_err_event(&g_fake, 6, 3, ORI_NOC_ERR_HDR_CORR, 0, 0x07, 1, 6);
  CHECK_EQ(ori_noc_irq_service(&g_noc, ORI_NOC_LOG_ALL_NODES | ORI_NOC_LOG_CLEAR_COUNTERS, recs,
                               4, &res),
           ORI_NOC_OK, "service, all nodes, counters cleared");
  CHECK_EQ(res.nodes_read, 8, "every node read");
  CHECK_EQ(res.num_recs, 1, "the node with the counter overflow reported");
  CHECK_EQ(g_fake.node[6].cnt[3][2] + (uint32_t)g_fake.node[6].cnt_ovf, 0,
           "counters and flag cleared");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, NULL, 2, &res), ORI_NOC_EINVAL, "null array");
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 2, NULL), ORI_NOC_EINVAL, "null result");

  /* The write-1-to-clear race (reliability specification, "Error log node"): an event that
   * arrives at a node after the service read its ERR_STATUS and before the write-back stays
   * pending, and the same call's next walk (IRQ_STATUS read again) services it. */
  fake_err_event(&g_fake, 2, 2, ORI_NOC_ERR_HDR_UNCORR, 1, 0x11, 3, 6);
  g_fake.race_armed = 1;
  g_fake.race_node = 2;
  g_fake.race_port = 2;
  g_fake.race_kind = ORI_NOC_ERR_ROUTE;
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "service with a race");
  CHECK_EQ(g_fake.races, 1, "the event arrived between the read and the write-back");
  CHECK_EQ(res.passes, 2, "a second walk");
  CHECK_EQ(res.num_recs, 2, "the pending event serviced by the second walk");
  CHECK_EQ(recs[0].status, 0x1u, "first visit: captured");
  CHECK_EQ(recs[1].node, 2, "second visit: the same node");
  CHECK_EQ(recs[1].status, 0x2u, "second visit: the overflow the event set");
  CHECK_EQ(res.irq_status_after, 0, "nothing pending after the call");
  CHECK_EQ(g_fake.node[2].cnt[2][4], 1, "the racing event counted");
  /* A second timeout pulse while the first one's flag is set: the write-back of the flag read
   * clears both (one bit cannot tell them apart), but the pulse also meets the held capture
   * and sets overflow, which keeps the node pending for the next walk. */
  r = g_fake.node[1].ni_cnt[ORI_NOC_NI_EVT_TIMEOUT];
  fake_ni_event(&g_fake, 1, 1u << ORI_NOC_NI_EVT_TIMEOUT);
  g_fake.race_armed = 1;
  g_fake.race_node = 1;
  g_fake.race_kind = 0;
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_OK, "timeout race");
  CHECK_EQ(res.num_recs, 2, "timeout race: serviced twice");
  CHECK_EQ(recs[0].status, 0x9u, "first visit: captured and timeout");
  CHECK_EQ(recs[1].status, 0x2u, "second visit: the overflow of the second pulse");
  CHECK_EQ(g_fake.node[1].ni_cnt[ORI_NOC_NI_EVT_TIMEOUT], r + 2, "both pulses counted");
  CHECK_EQ(g_fake.node[1].timeout_flag, 0, "timeout flag cleared at the end");

  /* A node that answers err stops the service with the chain error. */
  fake_err_event(&g_fake, 4, 2, ORI_NOC_ERR_ROUTE, 0, 0, 4, 1);
  g_fake.hang = 1;
  CHECK_EQ(ori_noc_irq_service(&g_noc, 0, recs, 4, &res), ORI_NOC_ETIMEOUT,
           "service, chain time-out");
  g_fake.hang = 0;
  CHECK_EQ(ori_noc_errlog_clear(&g_noc, 4, ORI_NOC_ERR_CLEAR_FLAGS), ORI_NOC_OK,
           "node 4 cleared after the time-out");
  clean("service");
}

/* ------------------------------------------------------------------------------------------ */
static void test_inject(void)
{
  ori_noc_inj_t inj;
  uint32_t h = 0;
  uint32_t p = 0;
  uint32_t v = 0;
  uint32_t raw = 0;

  start(0);
  CHECK_EQ(ori_noc_codeword_widths(&g_noc.fabric, &h, &p), ORI_NOC_OK, "widths edge");
  CHECK_EQ(h, 19, "edge header codeword (19,13)");
  CHECK_EQ(p, 72, "edge payload codeword (72,64)");
  memset(&inj, 0, sizeof(inj));
  inj.port = ORI_NOC_PORT_EAST;
  inj.vc = 2;
  inj.hdr_mask = 0x3u;
  inj.pl_mask[2] = 0x80u; /* codeword bit 71: check bit 7 */
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_OK, "arm once, East of router 5");
  CHECK_EQ(g_fake.node[5].inj[2][0], ORI_NOC_INJ_CTRL_ARM | (2u << 2), "INJ_CTRL {vc 2, arm}");
  CHECK_EQ(g_fake.node[5].inj[2][1], 0x3u, "header mask stored");
  CHECK_EQ(g_fake.node[5].inj[2][4], 0x80u, "payload mask word 2 stored");
  CHECK_EQ(ori_noc_inject_wait_fired(&g_noc, 5, 2, 10, &v), ORI_NOC_OK, "once fired");
  CHECK_EQ(v & ORI_NOC_INJ_CTRL_ARM, 0, "arm cleared itself");
  CHECK_EQ(v >> 2, 2, "VC kept");
  inj.site = ORI_NOC_INJ_SITE_PRE;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_OK, "arm once before the replay buffer");
  CHECK_EQ(g_fake.node[5].inj[2][0], ORI_NOC_INJ_CTRL_SITE | ORI_NOC_INJ_CTRL_ARM | (2u << 2),
           "INJ_CTRL {site 1, vc 2, arm}");
  CHECK_EQ(ori_noc_inject_wait_fired(&g_noc, 5, 2, 10, &v), ORI_NOC_OK, "site 1 once fired");
  CHECK_EQ(v, ORI_NOC_INJ_CTRL_SITE | (2u << 2), "site and VC kept, arm cleared");
  inj.site = 2;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "site 2");
  inj.site = ORI_NOC_INJ_SITE_LINK;
  inj.every = 1;
  inj.port = ORI_NOC_LOG_PORT_NI;
  inj.vc = 0;
  inj.hdr_mask = 0;
  inj.pl_mask[0] = 0x1u;
  inj.pl_mask[2] = 0;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_OK, "arm every, NI port");
  {
    const unsigned acc = g_fake.node_accesses;
    CHECK_EQ(ori_noc_inject_wait_fired(&g_noc, 5, 5, 6, &v), ORI_NOC_ENOTREADY,
             "every stays armed: bounded wait");
    CHECK_EQ(g_fake.node_accesses - acc, 6, "wait read INJ_CTRL exactly 6 times");
  }
  CHECK_EQ(ori_noc_inject_ctrl(&g_noc, 5, 5, &v), ORI_NOC_OK, "inject ctrl");
  CHECK_EQ(v, ORI_NOC_INJ_CTRL_ARM | ORI_NOC_INJ_CTRL_EVERY, "every and arm");
  CHECK_EQ(ori_noc_inject_disarm(&g_noc, 5, 5), ORI_NOC_OK, "disarm");
  CHECK_EQ(g_fake.node[5].inj[5][0], 0, "disarmed");
  CHECK_EQ(g_fake.node[5].inj[5][2], 1, "masks kept by disarm");
  inj.pl_mask[2] = 0x100u; /* codeword bit 72: beyond (72,64) */
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "payload mask beyond width");
  inj.pl_mask[2] = 0;
  inj.hdr_mask = 1u << 19;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "header mask beyond width");
  inj.hdr_mask = 1u << 18;
  inj.port = 6;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "port 6");
  inj.port = 1;
  inj.vc = 4;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "VC 4");
  inj.vc = 3;
  inj.every = 2;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "every 2");
  inj.every = 0;
  inj.port = ORI_NOC_PORT_WEST;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 0, &inj), ORI_NOC_EVERIFY,
           "router 0 has no West: the mask reads back 0");
  inj.port = ORI_NOC_PORT_SOUTH;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 0, &inj), ORI_NOC_EVERIFY, "router 0 has no South");
  CHECK_EQ(g_noc.fail_offset, 0x300u + 32u * 3u + 4u, "failing mask register");
  CHECK_EQ(ori_noc_inject_route_parity(&g_noc, 0, 1, 0), ORI_NOC_ENOTABLE,
           "route parity on a mesh");

  start(1);
  CHECK_EQ(ori_noc_codeword_widths(&g_noc.fabric, &h, &p), ORI_NOC_OK, "widths hub");
  CHECK_EQ(h, 16, "hub header codeword (16,11)");
  CHECK_EQ(p, 39, "hub payload codeword (39,32)");
  memset(&inj, 0, sizeof(inj));
  inj.port = ORI_NOC_PORT_WEST;
  inj.pl_mask[1] = 0x40u; /* bit 38, the last check bit */
  inj.hdr_mask = 0x8000u; /* bit 15 */
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 4, &inj), ORI_NOC_OK, "arm at the bridge, hub");
  inj.pl_mask[1] = 0x80u;
  CHECK_EQ(ori_noc_inject_arm(&g_noc, 4, &inj), ORI_NOC_EINVAL, "hub payload bit 39");
  g_fake.tbl_entry[6][7][1] = 0x8u | ORI_NOC_PORT_EAST;
  g_fake.tbl_par[6][7][1] = (uint8_t)fake_parity4(g_fake.tbl_entry[6][7][1]);
  CHECK_EQ(ori_noc_inject_route_parity(&g_noc, 6, 7, 1), ORI_NOC_OK, "route parity flip");
  CHECK_EQ(ori_noc_route_entry_read(&g_noc, 6, 7, 1, &raw), ORI_NOC_OK, "read flipped entry");
  CHECK_EQ(raw & 0xFu, 0x8u | ORI_NOC_PORT_EAST, "entry unchanged");
  CHECK_EQ((raw >> 5) & 1u, 1, "parity-error bit set");
  CHECK_EQ(ori_noc_inject_route_parity(&g_noc, 6, 8, 1), ORI_NOC_EINVAL, "route parity dst 8");
  clean("injection");
}

/* ------------------------------------------------------------------------------------------ */
static void test_counters(void)
{
  ori_noc_port_cnt_t pc;
  ori_noc_ni_cnt_t nc;
  ori_noc_mi_cnt_t mc;
  uint32_t v = 0;
  uint32_t a = 0;
  uint32_t b = 0;
  start(1);
  CHECK_EQ(ori_noc_cnt_ctrl(&g_noc, &v), ORI_NOC_OK, "cnt ctrl");
  CHECK_EQ(v, ORI_NOC_CNT_CTRL_ENABLE, "CNT_CTRL resets to enable");
  CHECK_EQ(ori_noc_cnt_freeze(&g_noc, 1), ORI_NOC_OK, "freeze");
  CHECK_EQ(g_fake.cnt_ctrl, 3, "freeze keeps enable");
  CHECK_EQ(ori_noc_cnt_enable(&g_noc, 0), ORI_NOC_OK, "disable");
  CHECK_EQ(g_fake.cnt_ctrl, 2, "disable keeps freeze");
  g_fake.node[3].port_cnt[2][1] = 77;
  CHECK_EQ(ori_noc_cnt_clear(&g_noc), ORI_NOC_OK, "clear");
  CHECK_EQ(g_fake.cnt_clears, 1, "one clear pulse");
  CHECK_EQ(g_fake.cnt_ctrl, 2, "clear keeps freeze and enable");
  CHECK_EQ(g_fake.node[3].port_cnt[2][1], 0, "clear zeroed the counters");
  CHECK_EQ(ori_noc_cnt_freeze(&g_noc, 0), ORI_NOC_OK, "unfreeze");
  CHECK_EQ(ori_noc_cnt_enable(&g_noc, 1), ORI_NOC_OK, "enable");
  CHECK_EQ(g_fake.cnt_ctrl, 1, "enable only");

  g_fake.node[1].port_cnt[2][0] = 40;
  g_fake.node[1].port_cnt[2][1] = 30;
  g_fake.node[1].port_cnt[2][2] = 5;
  g_fake.node[1].port_cnt[1][1] = 99; /* router 1 has no North: reads 0 */
  CHECK_EQ(ori_noc_cnt_port(&g_noc, 1, 2, &pc), ORI_NOC_OK, "port counters");
  CHECK_EQ(pc.busy * 10000 + pc.flits * 100 + pc.stalls, 403005, "busy, flits, stalls");
  CHECK_EQ(ori_noc_cnt_port(&g_noc, 1, 1, &pc), ORI_NOC_OK, "absent port");
  CHECK_EQ(pc.flits, 0, "absent port reads 0");
  CHECK_EQ(ori_noc_cnt_port(&g_noc, 1, 5, &pc), ORI_NOC_EINVAL, "port 5");
  g_fake.node[4].gated = 1234;
  CHECK_EQ(ori_noc_cnt_gated(&g_noc, 4, &v), ORI_NOC_OK, "gated");
  CHECK_EQ(v, 1234, "gated cycles");
  g_fake.node[6].ni_inj[0] = 1;
  g_fake.node[6].ni_inj[2] = 3;
  g_fake.node[6].ni_ej[1] = 5;
  CHECK_EQ(ori_noc_cnt_ni(&g_noc, 6, &nc), ORI_NOC_OK, "NI counters");
  CHECK_EQ(nc.inj[0] * 100 + nc.inj[1] * 10 + nc.inj[2], 103, "injected per class");
  CHECK_EQ(nc.ej[0] * 100 + nc.ej[1] * 10 + nc.ej[2], 50, "ejected per class");
  g_fake.node[0].ni_inj[0] = 9; /* router 0 has no NI: reads 0 */
  CHECK_EQ(ori_noc_cnt_ni(&g_noc, 0, &nc), ORI_NOC_OK, "NI counters, no NI");
  CHECK_EQ(nc.inj[0], 0, "absent NI reads 0");
  g_fake.node[2].mi[0] = 4;
  g_fake.node[2].mi[1] = 103;
  g_fake.node[2].mi[2] = 40;
  g_fake.node[2].mi[3] = 0;
  CHECK_EQ(ori_noc_cnt_mi(&g_noc, 2, &mc), ORI_NOC_OK, "MI counters");
  CHECK_EQ(mc.rd_count, 4, "rd count");
  CHECK_EQ(mc.rd_lat_sum, 103, "rd sum");
  CHECK_EQ(mc.rd_lat_max, 40, "rd max");
  CHECK_EQ(ori_noc_mi_avg_latency(&mc, &a, &b), ORI_NOC_OK, "average");
  CHECK_EQ(a, 25, "rd average 103 / 4 rounded down");
  CHECK_EQ(b, 0, "wr average with no completion");
  mc.wr_lat_sum = 0xFFFFFFFFu;
  mc.wr_count = 3;
  CHECK_EQ(ori_noc_mi_avg_latency(&mc, &a, &b), ORI_NOC_ESATURATED, "saturated sum");
  CHECK_EQ(a + b, 0, "averages 0 when saturated");
  CHECK_EQ(ori_noc_mi_avg_latency(NULL, &a, &b), ORI_NOC_EINVAL, "average null");
  g_fake.node[6].mi[0] = 8; /* router 6 is an SI: MI counters read 0 */
  CHECK_EQ(ori_noc_cnt_mi(&g_noc, 6, &mc), ORI_NOC_OK, "MI counters at an SI");
  CHECK_EQ(mc.rd_count, 0, "absent MI reads 0");
  CHECK_EQ(ori_noc_cnt_gated(&g_noc, 8, &v), ORI_NOC_EINVAL, "router 8");
  clean("counters");
}

/* ------------------------------------------------------------------------------------------ */
static void test_quiesce(void)
{
  uint32_t v = 0;
  uint32_t f = 0;
  start(1);
  /* Hub endpoints at routers 1, 2, 3, 5, 6, 7: indices 0..5. */
  CHECK_EQ(ori_noc_ep_index(&g_noc, g_fake.ep, 1), 0, "router 1: endpoint 0");
  CHECK_EQ(ori_noc_ep_index(&g_noc, g_fake.ep, 5), 3, "router 5: endpoint 3");
  CHECK_EQ(ori_noc_ep_index(&g_noc, g_fake.ep, 7), 5, "router 7: endpoint 5");
  CHECK_EQ(ori_noc_ep_index(&g_noc, g_fake.ep, 4), -1, "router 4: no endpoint");
  CHECK_EQ(ori_noc_ep_index(&g_noc, g_fake.ep, 8), -1, "router 8");

  g_fake.quiesce_req = 0x20u;
  g_fake.quiesce_ack = 0x20u;
  CHECK_EQ(ori_noc_quiesce_request(&g_noc, 0x08u), ORI_NOC_OK, "request endpoint 3");
  CHECK_EQ(g_fake.quiesce_req, 0x28u, "request keeps the other bit");
  CHECK_EQ(ori_noc_quiesce_wait(&g_noc, 0x08u, 10, &v), ORI_NOC_OK, "acknowledge");
  CHECK_EQ(v, 0x28u, "QUIESCE_ACK");
  CHECK_EQ(ori_noc_quiesce_ack(&g_noc, &v), ORI_NOC_OK, "ack read");
  CHECK_EQ(v, 0x28u, "ack read value");
  CHECK_EQ(ori_noc_quiesce_release(&g_noc, 0x08u), ORI_NOC_OK, "release endpoint 3");
  CHECK_EQ(g_fake.quiesce_req, 0x20u, "release keeps the other bit");
  CHECK_EQ(ori_noc_quiesce_wait_release(&g_noc, 0x08u, 10, &v), ORI_NOC_OK, "ack falls");
  CHECK_EQ(v, 0x20u, "QUIESCE_ACK after release");
  g_fake.ack_stuck_mask = 0x01u;
  CHECK_EQ(ori_noc_quiesce_request(&g_noc, 0x01u), ORI_NOC_OK, "request endpoint 0");
  CHECK_EQ(ori_noc_quiesce_wait(&g_noc, 0x01u, 25, &v), ORI_NOC_ENOTREADY,
           "no acknowledge: bounded");
  g_noc.poll_limit = 7;
  CHECK_EQ(ori_noc_quiesce_wait(&g_noc, 0x01u, 0, NULL), ORI_NOC_ENOTREADY,
           "no acknowledge: poll limit");
  g_noc.poll_limit = ORI_NOC_POLL_LIMIT;
  CHECK_EQ(ori_noc_quiesce_request(&g_noc, 0x40u), ORI_NOC_EINVAL, "endpoint 6 of 6");
  CHECK_EQ(ori_noc_quiesce_wait(&g_noc, 0x40u, 1, NULL), ORI_NOC_EINVAL, "wait endpoint 6");

  g_fake.node[7].ni_status = ORI_NOC_NI_STATUS_FENCED;
  g_fake.node[7].fenced_cnt = 3;
  CHECK_EQ(ori_noc_ni_status(&g_noc, 7, &v, &f), ORI_NOC_OK, "NI status");
  CHECK_EQ(v, ORI_NOC_NI_STATUS_FENCED, "fenced");
  CHECK_EQ(f, 3, "fenced count");
  CHECK_EQ(ori_noc_ni_status(&g_noc, 7, NULL, &f), ORI_NOC_OK, "fenced count only");
  CHECK_EQ(ori_noc_si_fence_clear(&g_noc, 7), ORI_NOC_OK, "fence clear");
  CHECK_EQ(g_fake.node[7].fence_clears, 1, "one fence-clear write");
  CHECK_EQ(ori_noc_si_fence_clear(&g_noc, 9), ORI_NOC_EINVAL, "fence clear router 9");
  CHECK_EQ(g_fake.node_errs, 0, "no node answered err");
  clean("quiesce");
}

/* ------------------------------------------------------------------------------------------ */
/* Link layer (driver document, "Link layer"; reliability specification, "Link-layer log";
 * link specification, "Link words" for the field positions).                                 */
/* ------------------------------------------------------------------------------------------ */
static void test_link_layout(void)
{
  ori_noc_link_layout_t l;
  uint32_t m = 0;
  start(0);
  CHECK_EQ(ori_noc_link_layout(&g_noc.fabric, &l), ORI_NOC_OK, "layout edge");
  CHECK_EQ(l.cred_w, 3, "edge: credit count 3 bits (depth 6)");
  CHECK_EQ(l.fwd_data_w, 9, "edge: forward data 9 bits");
  CHECK_EQ(l.fwd_w, 14, "edge: forward codeword 14 bits");
  CHECK_EQ(l.bwd_data_w, 14, "edge: backward data 14 bits");
  CHECK_EQ(l.bwd_w, 20, "edge: backward codeword 20 bits");
  /* Forward codeword [2:0] valid, [5:3] seq, [6] gen, [7] pre_hdr, [8] pre_pl, [13:9] check. */
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_VALID, 2, 1, &m), ORI_NOC_OK,
           "valid VC 2");
  CHECK_EQ(m, 0x004u, "valid VC 2 is bit 2");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_SEQ, 0, 0x5, &m), ORI_NOC_OK,
           "seq bits 0 and 2");
  CHECK_EQ(m, 0x028u, "seq bits at 3 and 5");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_GEN, 0, 1, &m), ORI_NOC_OK,
           "forward gen");
  CHECK_EQ(m, 0x040u, "forward gen is bit 6");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_CHK, 0, 0x1F, &m), ORI_NOC_OK,
           "forward check bits");
  CHECK_EQ(m, 0x3E00u, "forward check bits 13:9");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_PRE_HDR, 0, 1, &m),
           ORI_NOC_OK, "header mark");
  CHECK_EQ(m, 0x080u, "header mark is bit 7");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_PRE_PL, 0, 1, &m),
           ORI_NOC_OK, "payload mark");
  CHECK_EQ(m, 0x100u, "payload mark is bit 8");
  /* Backward codeword [8:0] cum (3 per VC), [11:9] seq, [12] nack, [13] gen, [19:14] check. */
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_CREDIT, 1, 0x1, &m),
           ORI_NOC_OK, "credit VC 1 bit 0");
  CHECK_EQ(m, 0x008u, "credit VC 1 bit 0 is bit 3");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_ACK, 0, 0x7, &m), ORI_NOC_OK,
           "ack");
  CHECK_EQ(m, 0xE00u, "ack bits 11:9");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_NACK, 0, 1, &m), ORI_NOC_OK,
           "nack");
  CHECK_EQ(m, 0x1000u, "nack is bit 12");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_GEN, 0, 1, &m), ORI_NOC_OK,
           "backward gen");
  CHECK_EQ(m, 0x2000u, "backward gen is bit 13");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_CHK, 0, 0x3F, &m), ORI_NOC_OK,
           "backward check bits");
  CHECK_EQ(m, 0xFC000u, "backward check bits 19:14");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_SEQ, 0, 0x8, &m),
           ORI_NOC_EINVAL, "seq bit 3 beyond the field");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_VALID, 3, 1, &m),
           ORI_NOC_EINVAL, "valid VC 3");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_NACK, 1, 1, &m),
           ORI_NOC_EINVAL, "nack with a VC");
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, 11, 0, 1, &m), ORI_NOC_EINVAL, "field 11");
  start(1);
  CHECK_EQ(ori_noc_link_layout(&g_noc.fabric, &l), ORI_NOC_OK, "layout hub");
  CHECK_EQ(l.cred_w, 3, "hub: credit count 3 bits (depth 4)");
  CHECK_EQ(l.fwd_w, 14, "hub: forward codeword 14 bits");
  CHECK_EQ(l.bwd_w, 20, "hub: backward codeword 20 bits");
}

static void test_link(void)
{
  ori_noc_link_inj_t inj;
  ori_noc_link_rec_t lr;
  ori_noc_link_cnt_t lc;
  ori_noc_err_rec_t recs[4];
  ori_noc_irq_result_t res;
  uint32_t v = 0;

  /* Without the link layer every link function answers ORI_NOC_ENOLINK with no access. */
  start(0);
  memset(&inj, 0, sizeof(inj));
  v = g_fake.window_reads + g_fake.window_writes;
  CHECK_EQ(ori_noc_link_log_read(&g_noc, 0, 0, &lr), ORI_NOC_ENOLINK, "no link: log");
  CHECK_EQ(ori_noc_link_inject_arm(&g_noc, 0, &inj), ORI_NOC_ENOLINK, "no link: inject");
  CHECK_EQ(ori_noc_link_failed(&g_noc, 0, &v), ORI_NOC_ENOLINK, "no link: failed");
  CHECK_EQ(ori_noc_link_port_counts(&g_noc, 0, 0, &lc), ORI_NOC_ENOLINK, "no link: counts");
  CHECK_EQ(ori_noc_link_status(&g_noc, 0, &v), ORI_NOC_ENOLINK, "no link: status");

  fake_init(&g_fake, 0);
  fake_set_link(&g_fake, 1);
  CHECK_EQ(ori_noc_init(&g_noc, &g_fake), ORI_NOC_OK, "init edge with the link layer");
  CHECK_EQ(g_noc.fabric.link_retry, 1, "CFG_EP.link_retry read");

  /* Injection: masks, read-back, modes; a once-arm clears after it fired. */
  inj.port = 1;
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_FWD_VALID, 0, 1, &inj.fwd_mask),
           ORI_NOC_OK, "valid mask");
  inj.fwd_mode = ORI_NOC_LINK_INJ_ONCE;
  CHECK_EQ(ori_noc_link_field_mask(&g_noc.fabric, ORI_NOC_LINK_BWD_NACK, 0, 1, &inj.bwd_mask),
           ORI_NOC_OK, "nack mask");
  inj.bwd_mode = ORI_NOC_LINK_INJ_EVERY;
  CHECK_EQ(ori_noc_link_inject_arm(&g_noc, 5, &inj), ORI_NOC_OK, "arm router 5 port 1");
  CHECK_EQ(g_fake.node[5].link_inj[1][1], 0x1u, "LINK_INJ_FWD");
  CHECK_EQ(g_fake.node[5].link_inj[1][2], 0x1000u, "LINK_INJ_BWD");
  CHECK_EQ(g_fake.node[5].link_inj[1][0],
           ORI_NOC_LINK_INJ_FWD_ARM | ORI_NOC_LINK_INJ_BWD_ARM | ORI_NOC_LINK_INJ_BWD_EVERY,
           "LINK_INJ_CTRL: forward once, backward every word");
  CHECK_EQ(ori_noc_link_inject_wait_fired(&g_noc, 5, 1, 10, &v), ORI_NOC_ENOTREADY,
           "backward every: stays armed");
  CHECK_EQ(v, ORI_NOC_LINK_INJ_BWD_ARM | ORI_NOC_LINK_INJ_BWD_EVERY, "forward once fired");
  CHECK_EQ(ori_noc_link_inject_disarm(&g_noc, 5, 1), ORI_NOC_OK, "disarm");
  CHECK_EQ(ori_noc_link_inject_ctrl(&g_noc, 5, 1, &v), ORI_NOC_OK, "ctrl read");
  CHECK_EQ(v, 0, "disarmed");
  inj.port = 6;
  CHECK_EQ(ori_noc_link_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "port 6");
  inj.port = 1;
  inj.fwd_mode = 3;
  CHECK_EQ(ori_noc_link_inject_arm(&g_noc, 5, &inj), ORI_NOC_EINVAL, "mode 3");
  /* An absent port (router 0 has no west port, 4) reads its masks back as zero. */
  inj.port = 4;
  inj.fwd_mode = ORI_NOC_LINK_INJ_ONCE;
  CHECK_EQ(ori_noc_link_inject_arm(&g_noc, 0, &inj), ORI_NOC_EVERIFY, "absent port");

  /* Counters, failed level, capture. */
  fake_link_event(&g_fake, 6, 2, ORI_NOC_LINK_ERR_SEQ, 3, 5);
  fake_link_event(&g_fake, 6, 2, ORI_NOC_LINK_ERR_HDR, 4, 4);
  fake_link_perf(&g_fake, 6, 2, 2, 7, 0);
  CHECK_EQ(ori_noc_link_port_counts(&g_noc, 6, 2, &lc), ORI_NOC_OK, "port counts");
  CHECK_EQ(lc.seq, 1, "sequence errors");
  CHECK_EQ(lc.hdr, 1, "header errors");
  CHECK_EQ(lc.retry, 2, "retries");
  CHECK_EQ(lc.replay, 7, "replayed flits");
  CHECK_EQ(lc.failed, 0, "not failed");
  CHECK_EQ(ori_noc_link_count(&g_noc, 6, 2, ORI_NOC_LINK_CNT_REPLAY, &v), ORI_NOC_OK,
           "one counter");
  CHECK_EQ(v, 7, "replayed flits, one read");
  fake_link_perf(&g_fake, 6, 2, 8, 0, 1);
  fake_link_event(&g_fake, 6, 2, ORI_NOC_LINK_ERR_FAIL, 1, 1);
  CHECK_EQ(ori_noc_link_failed(&g_noc, 6, &v), ORI_NOC_OK, "LINK_FAILED");
  CHECK_EQ(v, 0x4u, "port 2 failed");
  CHECK_EQ(ori_noc_link_port_counts(&g_noc, 6, 2, &lc), ORI_NOC_OK, "port counts again");
  CHECK_EQ(lc.failed, 1, "port 2 failed in the counts");
  CHECK_EQ(lc.retry, 10, "retries after the failure");
  CHECK_EQ(ori_noc_link_status(&g_noc, 6, &v), ORI_NOC_OK, "LINK_STATUS");
  CHECK_EQ(v, ORI_NOC_LINK_STATUS_CAPTURED | ORI_NOC_LINK_STATUS_OVERFLOW |
                  ORI_NOC_LINK_STATUS_FAILED,
           "captured, overflow, failed");

  /* The interrupt service reads the link log of a node flagged through ERR_STATUS.link and
   * counts it. */
  CHECK_EQ(ori_noc_irq_service(&g_noc, ORI_NOC_LOG_COUNTERS, recs, 4, &res), ORI_NOC_OK,
           "service");
  CHECK_EQ(res.irq_status, ORI_NOC_IRQ_ERROR, "error interrupt from the link log");
  CHECK_EQ(res.group, 1u << 6, "ERR_GROUP: node 6");
  CHECK_EQ(res.num_recs, 1, "one record");
  CHECK_EQ(res.link_recs, 1, "one link record");
  CHECK_EQ(res.link_captures, 1, "one link capture");
  CHECK_EQ(res.link_failed, 1u << 6, "node 6 link failed");
  CHECK_EQ(recs[0].has_link, 1, "record has the link log");
  CHECK_EQ(recs[0].status & ORI_NOC_ERR_STATUS_LINK, ORI_NOC_ERR_STATUS_LINK, "ERR_STATUS.link");
  CHECK_EQ(recs[0].link.kind, ORI_NOC_LINK_ERR_SEQ, "first link error: sequence");
  CHECK_EQ(recs[0].link.port, 2, "capture port");
  CHECK_EQ(recs[0].link.exp_seq, 3, "expected sequence");
  CHECK_EQ(recs[0].link.rcv_seq, 5, "received sequence");
  CHECK_EQ(recs[0].link.failed_raw, 0x4u, "LINK_FAILED in the record");
  CHECK_EQ(recs[0].link.cnt[2][ORI_NOC_LINK_CNT_RETRY], 10, "retries in the record");
  CHECK_EQ(g_fake.node[6].link_status_clear_writes, 1, "LINK_STATUS written back once");
  CHECK_EQ(ori_noc_link_status(&g_noc, 6, &v), ORI_NOC_OK, "LINK_STATUS after the service");
  CHECK_EQ(v, 0, "cleared exactly what was read");
  CHECK_EQ(ori_noc_irq_status(&g_noc, &v), ORI_NOC_OK, "IRQ_STATUS");
  CHECK_EQ(v, 0, "interrupt cleared");

  /* Read of the log without a clear, then with the counter clear. */
  fake_link_event(&g_fake, 9, 5, ORI_NOC_LINK_ERR_CTRL, 2, 0);
  CHECK_EQ(ori_noc_link_log_read(&g_noc, 9, ORI_NOC_LOG_NO_CLEAR, &lr), ORI_NOC_OK, "log read");
  CHECK_EQ(lr.captured, 1, "captured");
  CHECK_EQ(lr.kind, ORI_NOC_LINK_ERR_CTRL, "control-word error");
  CHECK_EQ(lr.port, 5, "NI port");
  CHECK_EQ(lr.has_counts, 0, "no counters without the flag");
  CHECK_EQ(g_fake.node[9].link_cap_valid, 1, "not cleared");
  CHECK_EQ(ori_noc_link_log_read(&g_noc, 9, ORI_NOC_LOG_COUNTERS | ORI_NOC_LOG_CLEAR_COUNTERS,
                                 &lr),
           ORI_NOC_OK, "log read and clear");
  CHECK_EQ(lr.cnt[5][ORI_NOC_LINK_CNT_CTRL], 1, "control-word counter");
  CHECK_EQ(g_fake.node[9].link_cap_valid, 0, "capture cleared");
  CHECK_EQ(g_fake.node[9].link_cnt[5][ORI_NOC_LINK_CNT_CTRL], 0, "counters cleared");
  CHECK_EQ(ori_noc_link_failed(&g_noc, 16, &v), ORI_NOC_EINVAL, "router 16");
  CHECK_EQ(g_fake.node_errs, 0, "no node answered err (absent ports read zero)");
  clean("link");
}

int main(void)
{
  test_state();
  test_global();
  test_errlog();
  test_service();
  test_inject();
  test_counters();
  test_quiesce();
  test_link_layout();
  test_link();
  printf("%u passed, %u failed\n", g_pass, g_fail);
  return g_fail == 0 ? 0 : 1;
}
