Error logging, injection and interrupts
=======================================

The team's own specification (the reference documents have no error handling). The routers,
NI flit ports and NIs detect and correct errors (router, network and AXI interface documents);
this unit counts and logs every event, injects errors on request and raises the interrupts.

Error log node (ori_err_log)
----------------------------

One per router position, beside its status-chain stop, in ``rtl/rel``. It takes the events of
that position: the router's ``hdr_err_o`` and ``pl_err_o`` per input port, the NI flit port's
ejection events (``hdr_err_o``, ``pl_err_o``, counted as port ``NumPorts``, "NI"), and the NI's
``ni_evt_t`` pulses. Events are registered on entry (one cycle later than the unit reports
them), so no unit's combinational event path reaches the log.

Node registers (status chain: the stop sends offsets ``0x000 - 0x3FF`` to the log node, which
keeps ``0x200 - 0x3FF`` and passes ``0x000 - 0x1FF`` on to the MI):

==============  ===============  ====  =================================================
offset          name             type  fields
==============  ===============  ====  =================================================
0x200           ERR_STATUS       W1C   ``[0]`` captured (a first error is held in the
                                       ERR_CAP registers), ``[1]`` overflow (an error
                                       that would have captured arrived while one was
                                       held, or beside the captured one), ``[2]``
                                       counter overflow (a counter of this node
                                       saturated at 0xFFFF), ``[3]``
                                       timeout seen (an MI ``timeout`` or an SI
                                       ``sub_timeout``); ``[4]`` link (RO: LINK_STATUS
                                       of this position is nonzero, "Link-layer log"
                                       below). A write of 1 clears bits 0 - 3
0x204           ERR_CLEAR        WO    ``[1]`` write 1: zero every error and NI event
                                       counter of this node; ``[0]`` has no effect
0x208           ERR_CAP_KIND     RO    ``[2:0]`` ``err_type_e`` of the captured event,
                                       ``[6:4]`` port (0..4 router ports, 5 NI), ``[10:8]``
                                       physical VC (0..5 with two VCs per class)
0x20C           ERR_CAP_INFO     RO    ``[7:0]`` syndrome, ``[20:16]`` SrcID, ``[28:24]``
                                       DestID
0x210           ERR_CAP_NI       RO    ``[9:0]`` the ``ni_evt_t`` bits of the captured NI
                                       event (ERR_CAP_KIND then reads 7)
0x220 + 32p     ERR_CNT          RO    counters, 16 bits each, saturating, for port ``p``
+ 4k                                   (0..5) and kind ``k``: 0 header corrected, 1 header
                                       uncorrectable, 2 payload corrected, 3 payload
                                       uncorrectable, 4 route, 5 VC mismatch
0x2E0 + 4k      NI_EVT_CNT       RO    NI event counters, k = 0 .. 7 (below)
0x300 - 0x3BF   INJ_*            RW    error injection (below)
0x3C0 + 4(k-8)  NI_EVT_CNT       RO    NI event counters, k = 8 (``data_chk``, 0x3C0) and
                                       9 (``addr_chk``, 0x3C4)
==============  ===============  ====  =================================================

* ``W1C``: write-1-to-clear. A write of ERR_STATUS clears exactly the bits written as 1 and
  leaves the others, so the interrupt service writes back the value it read: an event that
  set a bit after that read keeps its bit and its interrupt pending.
* The first event (of any kind except a corrected one, which is only counted) is captured
  until ERR_STATUS.captured is cleared; an event while captured sets overflow. Corrected
  events never capture. Clearing captured releases the capture (the ERR_CAP registers read
  zero) and leaves overflow as it is; clearing overflow leaves the capture. An event in the
  cycle of the clear is captured afresh.
* Counters count every event and saturate at 0xFFFF. ERR_STATUS.counter overflow is set
  when the node goes from no counter at 0xFFFF to some counter at 0xFFFF; a saturated
  counter reads 0xFFFF until the counters are cleared (ERR_CLEAR[1]), so saturation raises
  the flag and the interrupt once, and a counter that saturates while another of the node is
  still at 0xFFFF does not set it again (the counters show it). Clearing the counters leaves
  the flag as it is and re-arms it.
* NI events: ``proto_err``, ``decerr``, ``poison_rsp``, ``discard``, ``timeout``,
  ``late_drop``, ``lost_rsp``, ``sub_timeout``, counted at ``0x2E0 + 4*k`` (k = bit position
  from the least significant: discard 0, poison_rsp 1, decerr 2, proto_err 3, late_drop 4,
  timeout 5, lost_rsp 6, sub_timeout 7; NI_EVT_CNT of lost_rsp at 0x2F8, of sub_timeout at
  0x2FC), and with the AXI5 extensions (AXI network interface document, "AXI5 poison and
  data check") ``data_chk`` (k = 8, at 0x3C0: a W beat at an MI or an R beat at an SI whose
  data check failed, one per beat) and ``addr_chk`` (k = 9, at 0x3C4: a request at an MI whose
  address check failed, answered SLVERR); any of them except ``decerr`` and ``proto_err``
  (which are answers to the manager, not faults) captures as kind 7. ``lost_rsp`` (MI: a response proved lost by a younger one
  of its tag, answered SLVERR) and ``sub_timeout`` (SI: its subordinate did not answer in
  time, answered SLVERR and fenced) are defined by the AXI interface documents.
* The node's error flag (captured, overflow, counter overflow or link) and timeout flag
  (ERR_STATUS.timeout) go on the summary chain; an SI subordinate timeout thus raises the
  timeout interrupt as an MI timeout does. The node's group bit (ERR_GROUP) is set while
  ERR_STATUS is nonzero.
* Overflow is set only by an event that would have captured; corrected events and the
  ``decerr`` and ``proto_err`` pulses never set it. Mask bits beyond the configuration's
  codeword widths are not stored and read zero. ``inj_fire_o`` pulses in the cycle the
  flipped flit enters the output link register, so a flit right behind it is not flipped
  when ``every`` is clear. Unmapped offsets in ``0x200 - 0x3FF`` answer ``err``.

Link-layer log (ori_link_log)
-----------------------------

One per router position, beside its status-chain stop, at node offsets ``0xC00 - 0xFFF``,
built only when the configuration has the link layer (``cfg_t.link_retry``; the team's
architecture, section "Link layer with retry"; link document). Without it the stop answers
``err`` for the whole range and ERR_STATUS.link reads 0. It takes, per log port ``p`` (the
numbering of the error log: 0..4 router ports, 5 the NI flit port), the receiver events of
input port ``p`` (``ori_pkg::link_evt_t``: ``LinkErrCtrl``, ``LinkErrSeq``, ``LinkErrHdr``,
``LinkErrPl``; at the NI its ejection side), the sender events of output port ``p``
(``LinkErrBwd``, ``LinkErrFail``; at the NI its injection side) and the sender's counter
events (``ori_pkg::link_perf_t``: ``retry``, ``replay``, ``failed``). Events are registered
on entry. Registers of absent ports (a router port the topology leaves out, the NI port
where there is no endpoint) are not built: they read zero, their writes are accepted and have
no effect, their injection outputs are zero.

==============  ================  ====  ================================================
offset          name              type  fields
==============  ================  ====  ================================================
0xC00           LINK_STATUS       W1C   ``[0]`` captured (a first link error is held in
                                        LINK_CAP), ``[1]`` overflow (a link error
                                        arrived while one was held, or beside the
                                        captured one), ``[2]`` counter overflow (a
                                        link counter saturated at 0xFFFF), ``[3]``
                                        link failed (a
                                        ``LinkErrFail`` event, or a port's ``failed``
                                        level rose); a write of 1 clears a bit
0xC04           LINK_FAILED       RO    ``[5:0]`` bit ``p``: the ``failed`` level of log
                                        port ``p``'s sender (registered)
0xC08           LINK_CAP          RO    ``[2:0]`` ``link_err_e`` of the captured event,
                                        ``[6:4]`` log port, ``[23:16]`` expected sequence
                                        number (sender events: the replay start),
                                        ``[31:24]`` received sequence number; zero while
                                        nothing is captured
0xC0C           LINK_CLEAR        WO    ``[0]`` write 1: zero every link counter of this
                                        node; reads 0
0xC40 + 32p     LINK_CNT          RO    counters of log port ``p``, 16 bits each,
+ 4k                                    saturating: k = 0 control-check errors, 1
                                        sequence errors, 2 uncorrectable headers, 3
                                        uncorrectable payloads (receiver of input port
                                        ``p``), 4 backward-word check errors, 5 retries
                                        (replays started), 6 replayed flits (sender of
                                        output port ``p``)
0xD00 + 16p     LINK_INJ_CTRL     RW    ``[0]`` fwd_arm, ``[1]`` fwd_every, ``[2]``
                                        bwd_arm, ``[3]`` bwd_every (reset 0)
0xD04 + 16p     LINK_INJ_FWD      RW    forward control-word bits to flip at output port
                                        ``p`` (reset 0)
0xD08 + 16p     LINK_INJ_BWD      RW    backward-word bits to flip at the backward word
                                        that input port ``p`` sends (reset 0)
==============  ================  ====  ================================================

* Capture and overflow as in the error log: candidates of a cycle in the order port 0
  receiver, port 0 sender, port 1 receiver, .. port 5 sender; every event with a kind other
  than ``LinkErrNone`` is a candidate; the first is captured when nothing is held, every
  other candidate of the cycle and every candidate while one is held sets overflow.
* Counters count every event of their kind in its cycle: the receiver's four kinds, the
  sender's ``LinkErrBwd``, one per ``retry`` pulse and one per ``replay`` pulse; they
  saturate at 0xFFFF and set counter overflow as the error log's do. A ``LinkErrFail``
  event is captured and sets link failed; it has no counter.
* Injection (``ori_pkg::link_inj_t`` to the router's ``link_inj_i[p]`` or the NI flit
  port's): while ``fwd_arm`` is set the sender of output port ``p`` flips the masked bits of
  the forward control word of its next link word carrying a flit and pulses its forward
  fire; while ``bwd_arm`` is set the receiver of input port ``p`` flips the masked bits of
  its next backward word and pulses its backward fire. A fire clears its arm at the end of
  that cycle unless its ``every`` bit is set; a write of LINK_INJ_CTRL in the same cycle
  wins. The mask bit positions are the link document's; all 32 bits of each mask are
  stored.
* Any LINK_STATUS bit set raises the node's error flag and ERR_STATUS.link, so a link error
  or a link failure raises the error interrupt and the node's ERR_GROUP bit.
* Unmapped offsets in ``0xC00 - 0xFFF`` (``0xC10 - 0xC3F``, word 7 of each counter block,
  word 3 of each injection block, ``0xD60 - 0xFFF``, the blocks of ports beyond 5), a
  misaligned offset and a write to a read-only register answer ``err``.

Summary chain and interrupts
----------------------------

A registered OR chain beside the status chain: each log ORs its error and timeout flags into
the incoming summary, and sets the group bit of its own router index while its ERR_STATUS is
nonzero, and registers the word; the last stop's output reaches ``ori_cfg``. Global
registers (register document):

=======  =================  ====  =======================================================
offset   name               type  fields
=======  =================  ====  =======================================================
0x040    IRQ_STATUS         RO    ``[0]`` error summary, ``[1]`` timeout summary (levels
                                  from the chain; cleared by clearing the nodes)
0x044    IRQ_ENABLE         RW    ``[0]`` error, ``[1]`` timeout (reset 0)
0x048    IRQ_TEST           RW    ``[0]`` force the error interrupt, ``[1]`` force the
                                  timeout interrupt (reset 0)
0x05C    ERR_GROUP          RO    bit ``r``: ERR_STATUS of router position ``r`` is
                                  nonzero
=======  =================  ====  =======================================================

``irq_error_o = (IRQ_STATUS[0] & IRQ_ENABLE[0] & CTRL.err_report_en) | IRQ_TEST[0]`` and
``irq_timeout_o = (IRQ_STATUS[1] & IRQ_ENABLE[1]) | IRQ_TEST[1]``; both are register outputs
in the NoC clock domain (level interrupts). ``CTRL.err_report_en`` (reset 1, register
document) gates only the error interrupt: while it is clear the nodes still count, capture
and flag every event, and IRQ_STATUS still reads the summary. The driver's service routine
reads IRQ_STATUS and ERR_GROUP, reads ERR_STATUS (and the capture and link-log registers)
of the flagged nodes only, writes each ERR_STATUS value back to clear exactly the bits it
read, and reads IRQ_STATUS again after its walk (driver document).

Error injection
---------------

Per router output port and per NI injection port ``p`` (0..4 router output ports, 5 the NI
injection port), in the log node's range, 32 bytes per port:

=============  ===============  ====  ==================================================
offset         name             type  fields
=============  ===============  ====  ==================================================
0x300 + 32*p   INJ_CTRL         RW    ``[0]`` arm, ``[1]`` every (0: the next flit
                                      only, after which arm clears itself), ``[3:2]``
                                      physical VC (0..3), ``[4]`` site (0: the output link register,
                                      1: before the replay buffer; below); reset 0
0x304 + 32*p   INJ_HDR_MASK     RW    bits of the header codeword to flip
0x308 + 32*p   INJ_PL_MASK0     RW    payload codeword bits 31..0 to flip
0x30C + 32*p   INJ_PL_MASK1     RW    payload codeword bits 63..32
0x310 + 32*p   INJ_PL_MASK2     RW    payload codeword bits 95..64
0x314 + 32*p   INJ_PL_MASK3     RW    payload codeword bits 127..96
=============  ===============  ====  ==================================================

The node drives ``ori_pkg::inj_t`` ``{arm, vc, hdr_mask, pl_mask, pre}`` to the router's
output port (``inj_i[p]``) or the NI flit port's injection side; the masks flip bits of a flit
of the chosen VC at the site that INJ_CTRL[4] (``inj_t.pre``) selects, and the unit pulses
``inj_fire_o`` for each flit it flipped, so the node clears ``arm`` when ``every`` is clear.

Injection sites:

* Site 0, the output link register (``pre = 0``, the reset value): the flit of the chosen VC
  as it enters the output link register (after encoding at the NI; after payload correction,
  poison and the crossbar at a router). With the link layer this is a link error: the flit
  entering the link register is flipped, new or replayed, while the replay buffer keeps it
  unflipped, so with ``every`` clear the replay arrives clean (link document, "Sender");
  ``inj_fire_o`` is set in the cycle the flipped flit enters the link register.
* Site 1, before the replay buffer (``pre = 1``): the flit of the chosen VC as it leaves
  stage 2 toward the output port's sender (router: the crossbar output, the flit as it left
  the VC buffer and the stage-1 register, after payload correction and poison; NI injection
  port: the encoded flit of the class grant), before it is written into the replay buffer and
  before the sender's detector. It models an upset in a VC buffer or stage-1 register of the
  router (or in the NI before its link register): the replay buffer holds the flipped flit, a
  replay sends it flipped again, and the sender marks an uncorrectable codeword (link
  document, "Errors that enter the link"), so the receiving port handles it as an error before
  the link: a two-bit header flip is ``ErrHdrUncorr`` at the receiving input port with a drain
  or a rebuilt poisoned tail, a two-bit payload flip is ``ErrPlUncorr`` with poison at the
  receiving port, a one-bit flip is corrected there, and no link event, retry or replay
  follows. ``inj_fire_o`` is set in the cycle the flit is offered to the sender (the cycle it is
  written into the replay buffer; with no backlog the cycle it enters the link register) and
  only for a new flit, never for a replay. The replay of a flit flipped at site 1 is not
  flipped again by the injection (it carries the flip already).
* Without the link layer (``cfg.link_retry = 0``, the sensor hub) there is no replay buffer and
  both sites are the same point: the flit of the chosen VC entering the output link register
  is flipped and ``inj_fire_o`` set in that cycle, whatever ``pre`` is. The receiving port
  handles it as an error before the link in both cases, which is also what site 1 gives with
  the link layer, so a test of the error path with site 1 expects the same events on every
  configuration. Masks touch flits only, never the valid or
credit wires; bits beyond the configuration's codeword widths are ignored. The route-table
parity injection of the router specification stays as it is. With the link layer, the valid,
sequence and backward (credit, ACK, NACK) words are reached by the link-layer log's
injection registers ("Link-layer log" above).

Microarchitecture
-----------------

This section describes the RTL of the error log node and the link-layer log in ``rtl/rel``
(file list ``rtl/rel/rel.f``) and the injection hooks in the router and the NI flit port. It adds no
behaviour to the specification above; where the specification leaves a choice open, the
choice made is named here.

Files
~~~~~

=======================  ====================================================================
file                     content
=======================  ====================================================================
``ori_rel_pkg.sv``       log port numbering, register offsets and fields, ``cap_t`` (capture
                         record), ``sum_t`` (summary chain word), ``inj_ctrl_t``
``ori_err_log.sv``       node top: event entry registers, node register decode and read
                         mux, response register, MI pass-through, summary register
``ori_err_log_cnt.sv``   error counters and NI event counters, counter overflow flag
``ori_err_log_cap.sv``   first-error capture, overflow and timeout flags
``ori_err_log_inj.sv``   injection registers and their ``inj_t`` outputs
``ori_link_log.sv``      link-layer log: entry registers, counters, capture, LINK_STATUS,
                         decode, read mux, response register
``ori_link_log_inj.sv``  link control-wire injection registers, ``link_inj_t`` outputs
``ori_cnt_*.sv``         the performance-counter node (register document, "Counter node")
=======================  ====================================================================

Block diagram
~~~~~~~~~~~~~

.. code-block:: text

                                    ori_err_log (node_i = r)
   rtr_hdr_err_i[p], rtr_pl_err_i[p] --+
   ni_hdr_err_i, ni_pl_err_i (port 5) -+--> entry registers --+--> ori_err_log_cnt (counters)
   ni_evt_i ---------------------------+    (kind reset,      +--> ori_err_log_cap (capture,
                                             fields enabled)         overflow, timeout flag)
                                                                          |
   link_flag_i (link log) --+
   summary_i --> OR {group bit r, timeout flag, error flag} --> summary_q --> summary_o

   node_req_i --> decode (offset[9:5] block, offset[4:2] word) --+--> read mux --> rsp_q --+
             |                                                    +--> W1C and ERR_CLEAR    |
             |                                                    +--> ori_err_log_inj      |
             +--> offset < 0x200 (HasMi): mi_req_o --> MI --> mi_rsp_i --+                  |
                                                                         v                  v
                                        node_rsp_o = (MI access pending) ? mi_rsp_i : rsp_q

   ori_err_log_inj --> rtr_inj_o[p] (router output p), ni_inj_o (NI injection)
   rtr_inj_fire_i[p], ni_inj_fire_i --> arm clear (same cycle)

Log ports and presence
~~~~~~~~~~~~~~~~~~~~~~

Log port ``p`` = 0 .. 4 is the router's input port ``p`` (counters) or output port ``p``
(injection); log port 5 is the NI flit port (ejection events, injection port). A router port is
present when its bit of the parameter ``RtrPortEn`` is set (``ori_noc_node`` gives the router's port
set); port 5 and the NI event counters exist when ``HasNi`` is set (the router has an endpoint);
``HasMi`` (the endpoint is an MI) adds the MI pass-through. For absent ports no register is built:
their counters and injection registers read zero, writes to those injection registers are accepted
and have no effect, their ``inj_t`` outputs are zero and their event and fire inputs are ignored.

Event entry and counters
~~~~~~~~~~~~~~~~~~~~~~~~

* Every event input is registered on entry: the ``kind`` field in a reset register (so an
  idle port holds ``ErrNone``), the other fields in a datapath register loaded only with an
  event; the NI's ``ni_evt_t`` in a reset register. Counting and capture start from these
  registers, so an event reported in cycle ``t`` is visible in the registers from ``t + 2``.
* Counter ``(p, k)`` counts ``err_type_e`` value ``k + 1``. Each cycle it adds the number of the
  two registered events of its port (header side and payload side) that carry its kind, so
  all events of a cycle are counted in that cycle, whichever side reports them. The 17-bit sum
  saturates to 0xFFFF. NI event counter ``k`` adds bit ``k`` of the registered ``ni_evt_t``.
* ``ERR_CLEAR[1]`` zeroes every counter; the events of the clear cycle count from zero, so no
  event is lost by a clear. A counter register is enabled only in a cycle with an event or a
  clear.
* Counter overflow (``ERR_STATUS[2]``): the OR over the counters of ``count == 0xFFFF`` (the
  earlier saturation status), registered once more; the flag is set when the OR is high and
  its registered copy low, so it follows a saturation by one cycle more than the counter; its
  write-1-to-clear loses to a set in the same cycle. A per-counter edge detection would add a
  second 16-bit compare per counter; this costs two flops.

Capture
~~~~~~~

* Candidates of a cycle, in priority order: for log port 0, 1, .. 5 its header-side event,
  then its payload-side event, each when its kind is neither ``ErrNone`` nor a corrected kind;
  last the NI's ``ni_evt_t`` when any of ``discard``, ``poison_rsp``, ``late_drop``,
  ``timeout``, ``lost_rsp``, ``sub_timeout``, ``data_chk`` or ``addr_chk`` is set. The NI's bits of one cycle form one
  candidate: ERR_CAP_KIND reads 7, port 5, VC 0, ERR_CAP_INFO 0, and ERR_CAP_NI holds the
  capturing bits of that cycle (``decerr`` and ``proto_err`` are masked off).
* The timeout flag is set by a registered ``timeout`` or ``sub_timeout`` bit.
* ``ori_pkg::lowest_onehot`` picks the first candidate and an ``ori_onehot_mux`` selects its
  record; there is no search over cycles. With no capture held the record is loaded; overflow
  is set by every other candidate of the cycle and by every candidate while a capture is held.
* A write of ERR_STATUS with bit 0, 1 or 3 set clears the capture, overflow or the timeout
  flag, each on its own; the candidates of the clear cycle are applied after the clears, so
  the first of them is captured and an event of that cycle sets its flag again.
* The capture record is a datapath register without reset; the ERR_CAP registers read zero
  while no capture is held.

Node registers
~~~~~~~~~~~~~~

* Decode from the request fields, which the chain stop holds from ``req`` to ``ack``:
  ``offset[9:5]`` selects a block of 32 bytes and ``offset[4:2]`` the word. Block 0x10: status,
  clear, capture (words 0 .. 4); blocks 0x11 .. 0x16: the counters of log port ``block -
  0x11``, word = kind; block 0x17: NI event counters, word = bit; blocks 0x18 .. 0x1D: the
  injection registers of port ``block - 0x18``, words 0 .. 5; block 0x1E: NI event counters
  8 and 9, word = bit - 8.
* An access at 0x200 - 0x3FF is answered one cycle after ``req`` from the response register
  ``rsp_q`` (``ack`` for one cycle). ``err`` is set, without any effect, for an offset that is
  not word-aligned or not in the map (the gaps 0x214 - 0x21F, 0x238 - 0x23F and the other
  unused words of the counter blocks, 0x318 - 0x31F of each injection block, 0x3C8 - 0x3FF;
  the NI event block 0x2E0 - 0x2FF has no gap, its eight words are the eight counters), for
  a write to a read-only register and for an offset from 0x400 up (which the stop never
  sends). ERR_STATUS is writable (write-1-to-clear of bits 0 - 3; bit 4 and the others ignore
  the write). A read of ERR_CLEAR returns zero.
* 0x000 - 0x1FF: with ``HasMi`` the request is passed to ``mi_req_o`` in the same cycle (the
  ``req`` pulse gated by the range, the other fields unchanged) and a pending flag selects
  ``mi_rsp_i`` onto ``node_rsp_o`` until the MI's ack; the access takes the MI's latency.
  Without an MI the node answers ``err`` one cycle after ``req``.
* The read mux is an AND-OR of the block sources behind the one-hot block decode; the read
  data are registered in ``rsp_q``, so the path starts at the stop's request register and ends
  at ``rsp_q``.

Summary chain
~~~~~~~~~~~~~

``summary_o`` is a reset register of ``summary_i`` ORed with ``{group bit node_i, timeout flag,
error flag}`` (``ori_rel_pkg::sum_t``: bit 0 error, bit 1 timeout, as IRQ_STATUS, and
``group[MaxRouters-1:0]`` for ERR_GROUP). The error flag is capture valid, overflow, counter
overflow or ``link_flag_i``; the group bit is the error flag or the timeout flag, that is ERR_STATUS
nonzero. Group bits of router indices above a node are zero at its input. The node's router index is
a strap input (``node_i``), not a parameter: where synthesis sees the strap as a constant (the top
synthesized flat), those bits are constant zero in its register, synthesis removes those flops and
node ``r`` carries ``r + 1`` live group bits; where a router node is synthesized as a partition with
its straps at its ports, every one of its ``MaxRouters`` group bits keeps a flop (not measured).
With the nodes chained 0 .. N-1 a flag of node ``r`` reaches ``ori_cfg`` ``N - r`` cycles after the
cycle its flag register changes; the response word of the node access that changed it reaches the
chain master in the same cycle, and ``pready`` follows one cycle later, so a register read that
starts after that ``pready`` sees the new summary (the guarantee of the register document,
"Interrupts").

Injection registers and fire
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Per present port: INJ_CTRL ``{pre, vc, every, arm}`` and the masks, all reset to zero (software
  may arm a port without writing its masks). Only the mask bits within the configuration's
  codeword widths are stored (19 and 72 bits on the edge fabric, 16 and 39 on the hub); the
  other bits read zero, since the datapath ignores them.
* ``inj_t`` is driven from these registers. The datapath sets ``inj_fire_o`` combinationally
  in the cycle the flipped flit enters its link register, from registers only (the router's
  registered crossbar VC, the NI's grant); the node clears ``arm`` at the end of that cycle
  when ``every`` is clear, so the flit of the next cycle is not flipped and exactly one flit is
  changed. A fire pulse is therefore not registered on entry. A register write to INJ_CTRL in
  the same cycle as a fire pulse wins.
* Router (``ori_router_output``): site 0: the armed VC is compared with the one-hot VC of the
  flit entering the link register (``vc_q``, or with the link layer the sender's
  ``enter_valid_o``) and the flip mask goes to the sender's ``flit_flip_i``; site 1: the armed
  VC is compared with ``vc_q`` (the flit offered to the sender) and the header codeword
  ``{hdr_chk, hdr}`` and the payload codeword ``{pl_chk, payload}`` of the crossbar output are
  XORed with the low bits of the masks before the sender's ``nxt_flit_i``. Both after payload
  correction, poison and the crossbar. VC 3 matches no flit with one VC per class; with two
  (the torus) INJ_CTRL reaches physical VCs 0 to 3 only, so the requests' VCs 4 and 5 cannot be
  injected on (a known limitation of the two-bit field).
* NI flit port (``ori_ni_inject``): site 0 compares the armed VC with the VC entering the link
  register (the physical VC of the class grant, the class's sub-VC 0, or the sender's
  ``enter_valid_o``), site 1 with the physical VC of the class grant;
  the encoded codewords are XORed with the masks before the link register (site 0) or before
  the sender's ``nxt_flit_i`` (site 1). ``valid`` and the
  credit wires are never changed, so credit accounting is unaffected; the receiver sees an
  ordinary soft error.

Assertions
~~~~~~~~~~

One-hot0 register block decode; the capture's first-candidate select one-hot0 and present
exactly when a candidate is; overflow and capture valid rise only with a candidate; a fire
pulse only while armed (node) and only with a flit entering the link register (site 0) or
offered to the sender (site 1; router, NI); the
MI's ack only while an access is passed to it, and no request while it is pending; known
values on the request valid, the NI events and the registered event kinds. Link-layer log:
one-hot0 decode and first-candidate select, the first present exactly with a candidate, an
ack exactly one cycle after each ``req``, each fire pulse only while its side is armed.

Link-layer log (ori_link_log)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Presence: ``ori_noc_node`` builds it and sets its stop's ``HasLink`` only when
  ``Cfg.link_retry`` is set (an elaboration check in the module requires it); otherwise the
  injection outputs are zero, ``link_flag_i`` of the error log is zero and every link input
  is left unread. Per log port, the port's registers exist when the port does (the router
  ports of ``ori_pkg::port_en``, the NI port with ``HasNi``); an absent port has no entry
  register, counter or injection register.
* Ports of ``ori_noc_node`` (the status node, beside the error log's): inputs
  ``rtr_link_rx_evt_i``, ``rtr_link_tx_evt_i``, ``rtr_link_perf_i``,
  ``rtr_link_inj_fwd_fire_i``, ``rtr_link_inj_bwd_fire_i`` (``[NumPorts]``, from the router's
  ``link_rx_evt_o``, ``link_tx_evt_o``, ``link_perf_o``, ``link_inj_fwd_fire_o``,
  ``link_inj_bwd_fire_o``) and ``ni_link_rx_evt_i``, ``ni_link_tx_evt_i``,
  ``ni_link_perf_i``, ``ni_link_inj_fwd_fire_i``, ``ni_link_inj_bwd_fire_i`` (from the NI flit
  port's signals of the same names), each with a default of zero, so a status node whose
  link wires are left open is legal; outputs ``rtr_link_inj_o`` (``[NumPorts]``, to the
  router's ``link_inj_i``) and ``ni_link_inj_o`` (to the NI flit port's ``link_inj_i``),
  zero without the link layer. ``ori_noc`` gives the two outputs named signals
  (``router_link_inj``, ``node_ni_link_inj``) and leaves the inputs at their defaults until
  the link layer's wiring connects both sides.
* Entry: per present port the receiver and sender kinds (reset to ``LinkErrNone``), the
  ``link_perf_t`` bits (reset) and, for the ``failed`` rising edge, the registered level once
  more (reset); the sequence numbers of each side in a datapath register loaded with an
  event. An event at an input in cycle ``t`` is in the counters and flags from ``t + 2``.
* Counters: per present port seven 16-bit registers, each enabled only by its event or a
  clear (``LINK_CLEAR[0]``); an event adds one (at most one event per side and cycle); a
  counter at 0xFFFF is not enabled by an event. The counter-overflow flag follows the OR of
  the counters' saturation as the error log's does.
* Capture: candidates ``2p`` (receiver) and ``2p + 1`` (sender) of each port;
  ``ori_pkg::lowest_onehot`` and an ``ori_onehot_mux`` select the first record ``{kind, port,
  exp_seq, rcv_seq}``; capture valid, overflow, counter overflow and failed are reset flops,
  each with its write-1-to-clear and the set of the same cycle winning. The record is a
  datapath register loaded when a candidate finds no capture held.
* ``flag_o`` is the OR of the four flags, from flops; the error log uses it in its ERR_STATUS
  read and in its summary register, so a link flag reaches the summary one register later,
  as its own flags do.
* Node registers: decode from the request fields held by the stop, a one-hot0 AND-OR read
  multiplexer, the response register ``rsp_q``; every access is answered one cycle after
  ``req``. The injection registers (``ori_link_log_inj``) follow ``ori_err_log_inj``: per
  present port ``LINK_INJ_CTRL`` and two 32-bit masks, reset to zero, the fire pulses used in
  their cycle, a register write winning over a fire.
* Timing: every path starts at a register of the log or its stop: entry registers to the
  counters (a 16-bit increment and its enable) and to the capture select (a 12-input
  priority select and the one-hot multiplexer); the stop's request register through the
  decode and the 42-counter read multiplexer to ``rsp_q``. The inputs only load registers.
* Area: nothing of it is built on a configuration without the link layer (every shipped
  configuration today); with it, per present port 112 counter flops, 68 injection flops and
  about 30 entry flops, plus the 26-bit capture record.
