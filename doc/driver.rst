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
the HAL at the offsets of the generated ``sw/ori_regs.h``; node registers through the node
register window (register document, "Node register window"), at the offsets below.

Error codes added to those of the integration guide: ``ORI_NOC_ENOTREADY`` (-13), a bounded
wait ended before the hardware reached the state (quiesce acknowledge, injection fired);
``ORI_NOC_ESATURATED`` (-14), a counter read saturated, so a value derived from it (an average)
is not valid; ``ORI_NOC_ENOLINK`` (-15), the fabric has no link layer (``CFG_EP.link_retry``
reads 0), so the link-log functions have no registers to reach.

Node register access
--------------------

This section replaces the status-chain protocol of the integration guide's "Driver" section
(``CHAIN_ADDR``, ``CHAIN_WDATA``, ``CHAIN_CMD``, ``CHAIN_STATUS``, ``CHAIN_RDATA`` and
``CHAIN_CLEAR`` no longer exist; ``VERSION`` reads 2.0 and ``ori_noc_init`` requires major 2).
The HAL stays the two functions ``ori_hal_read32`` and ``ori_hal_write32``; it reports no
bus error, so the driver learns of a failed node access from ``NODE_ERR``.

* A node register is one HAL access at ``ORI_NOC_NODE_ADDR(node, offset)`` = ``0x20000 +
  0x1000 * node + offset`` (the offset of ``NODE`` in the generated ``ori_regs_t``): the
  transfer waits in hardware until the chain answers, so no poll loop is needed.
* ``ori_noc_node_read`` / ``ori_noc_node_write`` (node below the router count, offset at most
  0xFFF and 4-byte aligned, else ``ORI_NOC_EINVAL`` with no access) make that one access and
  then read ``NODE_ERR``: two HAL accesses in all. When ``NODE_ERR`` is nonzero they read
  ``NODE_ERR_ADDR``, write the ``NODE_ERR`` value back (write-1-to-clear), store node, offset,
  ``NODE_ERR`` and ``NODE_ERR_ADDR`` in the context's diagnostics (``fail_node``,
  ``fail_offset``, ``fail_status``, ``fail_addr``) and return ``ORI_NOC_ETIMEOUT`` when the
  timeout flag is set, ``ORI_NOC_ECHAIN`` otherwise; a failed read gives ``*value`` 0.
* ``ori_noc_node_read_raw`` / ``ori_noc_node_write_raw`` make the one access only (argument
  checks as above; a failed read returns 0), and ``ori_noc_node_check`` reads ``NODE_ERR``
  once and, when it is nonzero, handles it as above: a sequence of accesses costs one HAL
  access each plus one check. The run-time functions below use the raw accesses and one
  check per function call (the interrupt service: one per visited node), so a failure
  anywhere in the sequence fails the call; the read values of that call are then not used.
  ``ori_noc_updown_load`` and ``ori_noc_updown_verify`` make raw accesses with one check per
  router; the region functions and the single-register functions (``ori_noc_err_count``,
  ``ori_noc_route_entry_read``, injection control reads and writes) use the checked
  accesses.
* ``ori_noc_init`` reads ``NODE_ERR`` and clears a stale nonzero value
  (``noc->stale_node_errs`` counts them). ``ORI_NOC_EBUSY`` and ``ORI_NOC_EOVERRUN`` are no
  longer returned (kept in the enumeration for their numbers); ``poll_limit`` bounds only the
  poll loops of quiesce and injection waits, in reads of the register polled.

Node register offsets
---------------------

=========================  ==========================================================
constant                   node offset
=========================  ==========================================================
``ORI_NOC_ERR_STATUS``     0x200, write-1-to-clear ``[0]`` captured, ``[1]`` overflow,
                           ``[2]`` counter overflow, ``[3]`` timeout; ``[4]`` link (RO)
``ORI_NOC_ERR_CLEAR``      0x204 ``[1]`` counters
``ORI_NOC_ERR_CAP_*``      0x208 kind/port/VC, 0x20C syndrome/SrcID/DestID, 0x210 NI bits
``ORI_NOC_ERR_CNT_BASE``   0x220 + 32 * log port + 4 * kind (kind = ``err_type_e`` - 1)
``ORI_NOC_NI_EVT_CNT``     0x2E0 + 4 * ``ni_evt_t`` bit (0 discard .. 7 sub_timeout);
                           bits 8 (data_chk) and 9 (addr_chk) at 0x3C0 + 4 * (bit - 8)
                           (``ORI_NOC_NI_EVT_CNT_OFF(k)``)
``ORI_NOC_INJ_BASE``       0x300 + 32 * port: CTRL, HDR_MASK, PL_MASK0 .. 3
counter node               0x800 + 16 * port busy/flits/stall, 0x850 gated, 0x860 / 0x870
                           NI injected / ejected per class, 0x880 - 0x894 MI, 0x8A0
                           NI_STATUS, 0x8A4 NI_FENCED_CNT, 0x8A8 NI_CTRL
``ORI_NOC_LINK_STATUS``    0xC00, write-1-to-clear ``[0]`` captured, ``[1]`` overflow,
                           ``[2]`` counter overflow, ``[3]`` link failed
``ORI_NOC_LINK_FAILED``    0xC04 ``[5:0]`` failed level per log port
``ORI_NOC_LINK_CAP``       0xC08 kind ``[2:0]``, port ``[6:4]``, expected ``[23:16]``,
                           received ``[31:24]``
``ORI_NOC_LINK_CLEAR``     0xC0C ``[0]`` link counters
``ORI_NOC_LINK_CNT_BASE``  0xC40 + 32 * log port + 4 * kind (0 ctrl, 1 seq, 2 hdr, 3 pl,
                           4 bwd, 5 retry, 6 replay)
``ORI_NOC_LINK_INJ_BASE``  0xD00 + 16 * port: CTRL ``{bwd_every, bwd_arm, fwd_every,
                           fwd_arm}``, FWD mask, BWD mask
=========================  ==========================================================

Interrupt service and error logs
--------------------------------

.. code-block:: c

   int ori_noc_irq_service(ori_noc_t *noc, uint32_t flags, ori_noc_err_rec_t *recs,
                           uint32_t max_recs, ori_noc_irq_result_t *res);

1. Read ``IRQ_STATUS``. With neither bit set (and without ``ORI_NOC_LOG_ALL_NODES``) return
   at once: one register read, no node access.
2. Read ``ERR_GROUP`` (with ``ORI_NOC_LOG_ALL_NODES``: take every node as flagged). For each
   flagged node, in ascending order, read ``ERR_STATUS``; a value of zero (the node was
   cleared since the group read) is skipped.
3. For a node with a nonzero ``ERR_STATUS``, while the caller's array has room: read the
   capture registers (only when ``captured`` is set; they read zero otherwise), with
   ``ORI_NOC_LOG_COUNTERS`` every error and NI event counter (46 reads: 36 error, 10 NI); when ``link`` is set,
   read ``LINK_STATUS``, ``LINK_FAILED``, ``LINK_CAP`` (when its ``captured`` is set) and,
   with ``ORI_NOC_LOG_COUNTERS``, the link counters of the six log ports (42 reads). Then,
   unless ``ORI_NOC_LOG_NO_CLEAR``: write the ``LINK_STATUS`` value read back to
   ``LINK_STATUS`` (when link was set), then the ``ERR_STATUS`` value read back to
   ``ERR_STATUS`` (bits 0 - 3), so exactly the bits read are cleared and an event that came
   after the read stays pending; with ``ORI_NOC_LOG_CLEAR_COUNTERS`` also write
   ``ERR_CLEAR[1]`` (and ``LINK_CLEAR[0]`` when link was set). One ``NODE_ERR`` check ends
   the visit; on a failure the service returns its code and the node's record is not kept.
   A flagged node found when the array is full is counted in ``res->pending`` and left
   uncleared, so the interrupt stays raised and the next call takes it.
4. Read ``IRQ_STATUS`` again (``res->irq_status_after``). While it still has a bit set, no
   node was left pending and fewer than ``ORI_NOC_IRQ_PASSES`` (4) walks were made, go back
   to step 2: events that arrived during the walk are taken in the same call. A node write
   is complete when its transfer ends, and the summary chain is never slower than the
   status chain, so this read sees every clear of the walk (register document,
   "Interrupts").

``ori_noc_err_rec_t`` holds the node, the raw ``ERR_STATUS`` and capture words, their decoded
fields (``captured``, ``overflow``, ``cnt_overflow``, ``timeout``, kind, log port, VC,
syndrome, SrcID, DestID, NI bits), when read ``cnt[port][kind]`` and ``ni_cnt[k]``, and, with
``has_link`` set (ERR_STATUS.link was set and the link log was read), the link log
(``ori_noc_link_rec_t``: raw ``LINK_STATUS``, ``LINK_FAILED`` and ``LINK_CAP``, decoded
captured, overflow, counter overflow, failed, kind, port, expected and received sequence
numbers, and when read ``cnt[port][kind]``). ``ori_noc_irq_result_t`` gives the
``IRQ_STATUS`` read at entry and after the last walk, the ``ERR_GROUP`` of the first walk,
the records written, the nodes left pending, the ``ERR_STATUS`` reads made and the walks
made. ``IRQ_ENABLE`` and ``IRQ_TEST`` are not touched by the service.

Other functions: ``ori_noc_irq_status``, ``ori_noc_irq_enable``, ``ori_noc_irq_test``
(interrupt registers; enable and test are written and read back), ``ori_noc_err_group``
(``ERR_GROUP``), ``ori_noc_ctrl_set`` / ``_get`` (``CTRL``: clock-gate enable, error-report
enable), ``ori_noc_errlog_read`` (one node, same flags and clearing rule as a service visit),
``ori_noc_errlog_clear`` (``what``: ``ORI_NOC_ERR_CLEAR_FLAGS`` writes 0xF to
``ERR_STATUS``, clearing every flag whether read or not; ``ORI_NOC_ERR_CLEAR_COUNTERS``
writes ``ERR_CLEAR[1]``), ``ori_noc_err_count``, ``ori_noc_ni_evt_count``.

NI events (``ori_noc_ni_evt_e``, the ``ni_evt_t`` bit positions; ``ORI_NOC_NI_EVT_KINDS`` =
10): ``ORI_NOC_NI_EVT_DISCARD`` 0 .. ``ORI_NOC_NI_EVT_SUB_TIMEOUT`` 7, and the AXI5 events
``ORI_NOC_NI_EVT_DATA_CHK`` 8 (a W beat at an MI or an R beat at an SI failed its data
check) and ``ORI_NOC_NI_EVT_ADDR_CHK`` 9 (a request at an MI failed its address check and
was answered SLVERR) (AXI network interface document, "AXI5 poison and data check").
``ori_noc_ni_evt_count`` takes ``k`` = 0 .. 9 and reads ``ORI_NOC_NI_EVT_CNT_OFF(k)``
(0x2E0 + 4k below 8, 0x3C0 + 4(k - 8) from 8); the record's ``ni_evt`` holds
``ERR_CAP_NI[9:0]`` and ``ni_cnt[k]`` the ten counters.

Error injection
---------------

``ori_noc_inject_arm(noc, router, &inj)`` with ``ori_noc_inj_t`` ``{port, vc, every, hdr_mask,
pl_mask[4], site}``: port 0 .. 4 a router output port, 5 the NI injection port; VC 0 .. 3 (3
matches no flit); ``every`` 0 for the next flit only, 1 for every flit; ``site``
``ORI_NOC_INJ_SITE_LINK`` (0, the output link register: with the link layer a link error,
which is replayed) or ``ORI_NOC_INJ_SITE_PRE`` (1, before the replay buffer: an error that
enters the link, handled by the receiving port's error path; reliability specification,
"Error injection"), any other value rejected; a zeroed struct selects site 0; codeword bit ``i`` of a mask is
bit ``i % 32`` of word ``i / 32`` (flit and link specification, "SECDED code": bit ``i < k``
data bit ``i``, bit ``k + j`` check bit ``j``). The function rejects a mask bit beyond the
fabric's codeword widths (``ori_noc_codeword_widths``: 19 and 72 bits on the edge fabric, 16
and 39 on the hub, computed from the router count and ``CFG_WIDTH``), writes ``INJ_CTRL`` 0,
the five masks, reads the masks back (``ORI_NOC_EVERIFY`` on a difference: an absent port reads
zero), then writes ``INJ_CTRL`` ``{site, vc, every, arm}``. ``ori_noc_inject_disarm`` writes
``INJ_CTRL`` 0; ``ori_noc_inject_ctrl`` reads it; ``ori_noc_inject_wait_fired`` polls it until
``arm`` reads 0 (a once-injection fired), at most ``polls`` reads (0: ``poll_limit``).
``ori_noc_inject_route_parity(noc, router, dst, phase)`` reads the route-table entry and writes
it back unchanged with inverted parity (``ORI_NOC_ENOTABLE`` on a dimension-order fabric).

Link layer
----------

Every function here returns ``ORI_NOC_ENOLINK`` without an access when ``CFG_EP.link_retry``
reads 0, and ``ORI_NOC_EINVAL`` for a log port beyond 5.

* ``ori_noc_link_inject_arm(noc, router, &inj)`` with ``ori_noc_link_inj_t`` ``{port,
  fwd_mode, fwd_mask, bwd_mode, bwd_mask}`` (mode ``ORI_NOC_LINK_INJ_OFF`` 0, ``_ONCE`` 1,
  ``_EVERY`` 2): writes ``LINK_INJ_CTRL`` 0, both masks, reads the masks back
  (``ORI_NOC_EVERIFY`` on a difference: an absent port reads zero), then writes
  ``LINK_INJ_CTRL`` with each side armed (``_ONCE``) or armed with its every bit
  (``_EVERY``). ``fwd_mask`` flips bits of the forward control word at output port ``port``,
  ``bwd_mask`` bits of the backward word that input port ``port`` sends (bit positions: link
  document). ``ori_noc_link_inject_disarm`` writes ``LINK_INJ_CTRL`` 0;
  ``ori_noc_link_inject_ctrl`` reads it; ``ori_noc_link_inject_wait_fired`` polls it until
  both arm bits read 0 (once-injections fired), at most ``polls`` reads (0: ``poll_limit``),
  ``ORI_NOC_ENOTREADY`` at the bound.
* ``ori_noc_link_log_read(noc, router, flags, &rec)``: ``LINK_STATUS``, ``LINK_FAILED``,
  ``LINK_CAP`` and, with ``ORI_NOC_LOG_COUNTERS``, the counters, into ``ori_noc_link_rec_t``;
  unless ``ORI_NOC_LOG_NO_CLEAR`` it writes the ``LINK_STATUS`` value back (write-1-to-
  clear) and with ``ORI_NOC_LOG_CLEAR_COUNTERS`` writes ``LINK_CLEAR[0]``.
* ``ori_noc_link_count(noc, router, port, kind, &count)`` reads one link counter (kind 0 ..
  6); ``ori_noc_link_port_counts(noc, router, port, &c)`` reads the seven of a port and
  ``LINK_FAILED`` (eight raw reads, one ``NODE_ERR`` check) into ``ori_noc_link_cnt_t``
  ``{ctrl, seq, hdr, pl, bwd, retry, replay, failed}``: ``retry`` counts the replays the
  port's sender started, ``replay`` the flits it sent again, ``failed`` is its bit of
  ``LINK_FAILED``.
* ``ori_noc_link_failed(noc, router, &failed)`` reads ``LINK_FAILED`` (bit ``p``: the sender
  of log port ``p`` reports its link failed); ``ori_noc_link_status(noc, router, &status)``
  reads ``LINK_STATUS`` and clears nothing.
* Control-wire masks by field, without a register access: ``ori_noc_link_layout(fabric,
  &layout)`` gives the widths of the link document's words (``cred_w`` = clog2(vc_depth + 1),
  ``fwd_w`` 12 and ``bwd_w`` 20 on both shipped configurations; the driver reads no NI buffer
  depth, so it assumes the NI depth is at most the VC depth, as on both), and
  ``ori_noc_link_field_mask(fabric, field, vc, bits, &mask)`` places ``bits`` (bit 0 the
  field's lowest) at field ``field`` of its codeword: forward ``ORI_NOC_LINK_FWD_VALID`` (the
  valid bit of VC ``vc``), ``_SEQ``, ``_GEN``, ``_CHK``; backward
  ``ORI_NOC_LINK_BWD_CREDIT`` (the cumulative count of VC ``vc``), ``_ACK`` (the expected
  sequence number, which acknowledges the flits before it), ``_NACK``, ``_GEN``, ``_CHK``.
  Masks of several fields are ORed into ``fwd_mask`` or ``bwd_mask``; ``ORI_NOC_EINVAL`` for a
  bit beyond the field, a VC beyond 2 or an unknown field. "Once" (``ORI_NOC_LINK_INJ_ONCE``)
  flips the next word (forward: the next word carrying a flit), "every"
  (``ORI_NOC_LINK_INJ_EVERY``) every such word while armed.
* The interrupt service reads a flagged node's link log when its ``ERR_STATUS.link`` is set
  (the record's ``has_link`` and ``link``) and counts in its result the records with the link
  log (``link_recs``), those with a first link error captured (``link_captures``) and, as a
  bit per node, the nodes whose ``LINK_STATUS.failed`` it read (``link_failed``).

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
need no register access. The commands 0 to 7 and their direct tasks are unchanged. The
bridge is the bench's (``sw/dpi``); the functions added with the node register window
(``ori_noc_node_read_raw``, ``_write_raw``, ``ori_noc_node_check``, ``ori_noc_err_group``
and the link-layer functions) and the renamed record fields (``cnt_overflow``,
``has_link``, ``link``) are not in it yet.

Limits
------

* A node access that fails is known only from ``NODE_ERR``: the HAL reports no PSLVERR. A
  function that makes several raw accesses checks once at its end, so it cannot tell which
  of them failed (``NODE_ERR_ADDR`` names the first).
* An event that arrives at a node after the service read ``ERR_STATUS`` stays pending: the
  service clears only the bits it read. An event that arrives while a capture is held only
  sets overflow (its details are lost), as the specification says.
* After ``ORI_NOC_IRQ_PASSES`` walks with ``IRQ_STATUS`` still set (an event source faster
  than the walk) the service returns with ``res->irq_status_after`` nonzero; the caller calls
  it again while the interrupt line is raised.
* ``ori_noc_inject_arm`` cannot verify ``INJ_CTRL`` after arming (a once-injection may fire
  before the read); an injection at an absent port with all-zero masks is not detected. The
  same holds for the link injection.
* The quiesce wait bounds are counts of ``QUIESCE_ACK`` reads, not time: the caller chooses a
  bound that covers the MI timeout when transactions may time out.

What was run
------------

With the node register window: the driver sources (``ori_noc_drv.c``, ``ori_noc_rel.c``,
``ori_noc_topo.c``) were compiled with ``gcc -std=c11 -Wall -Wextra -Werror -O2`` and as C++
(``g++ -std=c++17 -x c++ -Wall -Wextra -Werror``), without warnings, and the model comparison
(``make build/sw/ori_noc_drv_model_check``, then running it) gave 280 passed, 0 failed.
``make sw`` (host self tests against the register-level fake, which models the node window,
``NODE_ERR``, ``ERR_GROUP`` and write-1-to-clear, and can raise an event between the service's
read and its write-back): ``ori_noc_drv_selftest`` 211 passed, ``ori_noc_rel_selftest`` 289
passed, ``ori_noc_drv_model_check`` 280 passed, 0 failed each. The top-level tests of the
sensor hub run their bring-up, table load and verify, region programming, interrupt service
and error-log reads through this driver over DPI (``make test``; the results of the last run
are in the test plan and the known-issues list). The link-layer functions are DPI commands 41
to 48 of the bridge (``ori_drv_dpi_pkg``: injection arm, disarm, control and wait, link-log
read, port counters, ``LINK_FAILED``, ``LINK_STATUS``; record fields ``OriDrvRecLink*``;
``ori_drv_link_field_mask`` and ``ori_drv_link_width`` without register access) and tasks of
the top bench's ``ori_top_drv`` (``link_inj_arm``, ``link_log_read``, ``link_port_counts``,
``link_failed`` and the others); the host tests (``ori_noc_rel_selftest``, with the fake's
link-layer log switched on) cover the layout, the field masks, the injection modes,
counters, failure, capture and the service's link accounting: ``make sw`` gave
``ori_noc_drv_selftest`` 211 passed, ``ori_noc_rel_selftest`` 394 passed,
``ori_noc_drv_model_check`` 280 passed, 0 failed each. No top-level test calls the link-layer
commands yet (known-issues list).
