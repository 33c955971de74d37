C driver: reliability, counters, quiesce and timeouts
=====================================================

The bring-up part of the driver (identification, status-chain access, address regions, up-down
tables, the DPI-C bridge) is described in the integration guide, section "Driver". This
document describes the functions that service interrupts, read and clear the error logs, inject
errors, read the performance counters, quiesce interfaces and set the timeouts
(``sw/ori_noc_rel.c``, declared in ``sw/ori_noc_drv.h``). They follow the reliability
specification ("Error log node", "Summary chain and interrupts", "Error injection") and the
register specification (global registers, "Performance counters"). Plain C11, no dynamic
allocation; every wait on the hardware is a poll loop with a bound; every function returns
``ORI_NOC_OK`` (0) or a negative ``ori_noc_err_e`` code. Global registers are reached through
the HAL at the offsets of the generated ``sw/ori_regs.h``; node registers through
``ori_noc_node_read`` / ``ori_noc_node_write`` (status chain), at the offsets below.

Error codes added to those of the integration guide: ``ORI_NOC_ENOTREADY`` (-13), a bounded
wait ended before the hardware reached the state (quiesce acknowledge, injection fired);
``ORI_NOC_ESATURATED`` (-14), a counter read saturated, so a value derived from it (an average)
is not valid.

Node register offsets
---------------------

=========================  ==========================================================
constant                   node offset
=========================  ==========================================================
``ORI_NOC_ERR_STATUS``     0x200 ``[0]`` captured, ``[1]`` overflow, ``[2]`` saturated,
                           ``[3]`` timeout
``ORI_NOC_ERR_CLEAR``      0x204 ``[0]`` capture and flags, ``[1]`` counters
``ORI_NOC_ERR_CAP_*``      0x208 kind/port/VC, 0x20C syndrome/SrcID/DestID, 0x210 NI bits
``ORI_NOC_ERR_CNT_BASE``   0x220 + 32 * log port + 4 * kind (kind = ``err_type_e`` - 1)
``ORI_NOC_NI_EVT_CNT``     0x2E0 + 4 * ``ni_evt_t`` bit (0 discard .. 7 sub_timeout)
``ORI_NOC_INJ_BASE``       0x300 + 32 * port: CTRL, HDR_MASK, PL_MASK0 .. 3
counter node               0x800 + 16 * port busy/flits/stall, 0x850 gated, 0x860 / 0x870
                           NI injected / ejected per class, 0x880 - 0x894 MI, 0x8A0
                           NI_STATUS, 0x8A4 NI_FENCED_CNT, 0x8A8 NI_CTRL
=========================  ==========================================================

Interrupt service and error logs
--------------------------------

.. code-block:: c

   int ori_noc_irq_service(ori_noc_t *noc, uint32_t flags, ori_noc_err_rec_t *recs,
                           uint32_t max_recs, ori_noc_irq_result_t *res);

1. Read ``IRQ_STATUS``. With neither bit set (and without ``ORI_NOC_LOG_ALL_NODES``) return
   at once: no chain access.
2. For every node 0 .. N-1 read ``ERR_STATUS``. A node is flagged when it has a capture,
   overflow or timeout flag (with ``ORI_NOC_LOG_COUNTERS`` or ``ORI_NOC_LOG_ALL_NODES`` also a
   saturated counter).
3. For a flagged node, while the caller's array has room: read the capture registers (only when
   a capture is held; they read zero otherwise), with ``ORI_NOC_LOG_COUNTERS`` every error and
   NI event counter (44 reads), then write ``ERR_CLEAR`` (capture and flags; with
   ``ORI_NOC_LOG_CLEAR_COUNTERS`` also the counters; nothing with ``ORI_NOC_LOG_NO_CLEAR``), and
   store a record. A flagged node found when the array is full is counted in ``res->pending``
   and left uncleared, so the interrupt stays raised and the next call takes it.

``ori_noc_err_rec_t`` holds the node, the raw ``ERR_STATUS`` and capture words, their decoded
fields (captured, overflow, saturated, timeout, kind, log port, VC, syndrome, SrcID, DestID,
NI bits) and, when read, ``cnt[port][kind]`` and ``ni_cnt[k]``. ``ori_noc_irq_result_t`` gives
the ``IRQ_STATUS`` read at entry, the records written, the nodes left pending and the status
reads made. ``IRQ_ENABLE`` and ``IRQ_TEST`` are not touched by the service.

Other functions: ``ori_noc_irq_status``, ``ori_noc_irq_enable``, ``ori_noc_irq_test``
(interrupt registers; enable and test are written and read back), ``ori_noc_ctrl_set`` /
``_get`` (``CTRL``: clock-gate enable, error-report enable), ``ori_noc_errlog_read`` (one node,
same flags), ``ori_noc_errlog_clear``, ``ori_noc_err_count``, ``ori_noc_ni_evt_count``.

Error injection
---------------

``ori_noc_inject_arm(noc, router, &inj)`` with ``ori_noc_inj_t`` ``{port, vc, every, hdr_mask,
pl_mask[4]}``: port 0 .. 4 a router output port, 5 the NI injection port; VC 0 .. 3 (3 matches
no flit); ``every`` 0 for the next flit only, 1 for every flit; codeword bit ``i`` of a mask is
bit ``i % 32`` of word ``i / 32`` (flit and link specification, "SECDED code": bit ``i < k``
data bit ``i``, bit ``k + j`` check bit ``j``). The function rejects a mask bit beyond the
fabric's codeword widths (``ori_noc_codeword_widths``: 19 and 72 bits on the edge fabric, 16
and 39 on the hub, computed from the router count and ``CFG_WIDTH``), writes ``INJ_CTRL`` 0,
the five masks, reads the masks back (``ORI_NOC_EVERIFY`` on a difference: an absent port reads
zero), then writes ``INJ_CTRL`` ``{vc, every, arm}``. ``ori_noc_inject_disarm`` writes
``INJ_CTRL`` 0; ``ori_noc_inject_ctrl`` reads it; ``ori_noc_inject_wait_fired`` polls it until
``arm`` reads 0 (a once-injection fired), at most ``polls`` reads (0: ``poll_limit``).
``ori_noc_inject_route_parity(noc, router, dst, phase)`` reads the route-table entry and writes
it back unchanged with inverted parity (``ORI_NOC_ENOTABLE`` on a dimension-order fabric).

Counters
--------

``ori_noc_cnt_enable`` and ``ori_noc_cnt_freeze`` set or clear their ``CNT_CTRL`` bit
(read-modify-write, read back); ``ori_noc_cnt_clear`` writes the clear pulse with the other
two bits unchanged; ``ori_noc_cnt_ctrl`` reads ``CNT_CTRL``. Readers: ``ori_noc_cnt_port``
(busy, flits, stalls of one output port), ``ori_noc_cnt_gated``, ``ori_noc_cnt_ni`` (injected
and ejected flits per class), ``ori_noc_cnt_mi`` (read and write counts, latency sums and
maxima). ``ori_noc_mi_avg_latency`` divides sum by count in software, rounded down (0 without a
completion), and returns ``ORI_NOC_ESATURATED`` (averages 0) when a sum or count read
``0xFFFFFFFF``. A consistent snapshot of the fabric: freeze, read, unfreeze.

Quiesce and NI status
---------------------

Masks are over endpoint indices (the number of routers below the endpoint's router that have
an endpoint; ``ori_noc_ep_index`` computes it from an endpoint table). ``ori_noc_quiesce_request``
and ``_release`` set and clear bits of ``QUIESCE_REQ`` (read-modify-write, read back);
``ori_noc_quiesce_wait`` polls ``QUIESCE_ACK`` until every bit of the mask is set,
``ori_noc_quiesce_wait_release`` until every one is clear (the four-phase handshake), each at
most ``polls`` reads (0: ``poll_limit``), ``ORI_NOC_ENOTREADY`` at the bound; a bit beyond the
endpoint count is ``ORI_NOC_EINVAL``. ``ori_noc_quiesce_ack`` reads ``QUIESCE_ACK``.
``ori_noc_ni_status`` reads ``NI_STATUS`` and ``NI_FENCED_CNT``; ``ori_noc_si_fence_clear``
writes ``NI_CTRL`` bit 0 (after the SI's endpoint was reset).

Timeouts
--------

``ori_noc_timeout_set(noc, mi_limit, prescale, si_limit)`` writes ``TIMEOUT_PRESCALE``,
``TIMEOUT_LIMIT`` and ``SI_TIMEOUT_LIMIT`` (16 bits each, ``ORI_NOC_EINVAL`` beyond) and reads
each back; ``ori_noc_timeout_get`` reads them.

DPI-C
-----

Every function is a command of the bridge (``sw/dpi/ori_noc_drv_dpi.c``), numbered in
``ori_drv_dpi_pkg::ori_drv_cmd_e`` (8 to 39), run the stepped way with ``ori_drv_run`` (the top
bench's ``drv_call``) or the direct way with the context task ``ori_drv_call``. Arguments and
outputs are listed at each enumerator; outputs beyond ``o0 .. o3`` (NI ejected counts, MI write
sums, averages) are read with ``ori_drv_out(i)``. The masks of the next injection are set with
``ori_drv_set_inj_masks(hdr, pl0, pl1, pl2, pl3)`` before ``OriDrvCmdInjectArm``. Records of
the last service or error-log read: ``ori_drv_num_recs()`` and ``ori_drv_rec(idx, field)``
(fields ``OriDrvRec*``, counters at ``OriDrvRecCnt + 6 * port + kind`` and ``OriDrvRecNiCnt +
k``; up to 32 records). ``ori_drv_ep_index(router)`` and ``ori_drv_codeword_width(which)``
need no register access. The commands 0 to 7 and their direct tasks are unchanged.

Limits
------

* An event that arrives at a node between the service's capture read and its ``ERR_CLEAR``
  is counted but its capture or overflow flag is cleared unseen; the counters keep it. The
  summary of a node that is cleared falls at most N NoC cycles later, and the service does not
  re-read ``IRQ_STATUS`` after its walk: the caller calls it again while the interrupt line is
  raised.
* The service reads every node's ``ERR_STATUS`` (no per-node summary register exists), so a
  call costs N chain accesses plus 4 per flagged node (48 with the counters).
* ``ori_noc_inject_arm`` cannot verify ``INJ_CTRL`` after arming (a once-injection may fire
  before the read); an injection at an absent port with all-zero masks is not detected.
* The quiesce wait bounds are counts of ``QUIESCE_ACK`` reads, not time: the caller chooses a
  bound that covers the MI timeout when transactions may time out.

What was run
------------

``make sw``: ``ori_noc_rel_selftest`` (every function of this document against the
register-level fake of ``sw/test/ori_fake_regs.c``, which models the global registers, the
chain window and the error-log and counter nodes from the specifications: decoded records,
capture and overflow rules, NI events, the record limit and pending nodes, bounded waits,
injection mask widths and absent ports, route parity, counter control, absent parts reading 0,
averages and saturation, quiesce masks and endpoint indices, timeouts, argument checks, no
chain protocol violation) gave 256 passed, 0 failed; the bring-up self test, now on the same
fake, 205 passed, 0 failed; the model comparison 280 passed, 0 failed. The DPI bridge was
compiled as C11 and as C++ (``make sw``); its new commands have not been run in a simulation
yet, and the driver has not run against the RTL of the error-log or counter nodes.
