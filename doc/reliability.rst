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

Node registers (status chain, at the stop's NI range ``0x200 - 0x3FF``; the stop routes
``0x200 - 0x3FF`` to the log and ``0x000 - 0x1FF`` to the MI):

=======  ===============  ====  =========================================================
offset   name             type  fields
=======  ===============  ====  =========================================================
0x200    ERR_STATUS       RO    ``[0]`` first error captured, ``[1]`` overflow (an error
                                arrived while one was captured), ``[2]`` a counter
                                saturated
0x204    ERR_CLEAR        WO    ``[0]`` write 1: clear the capture and overflow, ``[1]``
                                write 1: clear every counter of this node
0x208    ERR_CAP_KIND     RO    ``[2:0]`` ``err_type_e`` of the captured event, ``[6:4]``
                                port (0..4 router ports, 5 NI), ``[9:8]`` VC
0x20C    ERR_CAP_INFO     RO    ``[7:0]`` syndrome, ``[20:16]`` SrcID, ``[28:24]`` DestID
0x210    ERR_CAP_NI       RO    ``[5:0]`` the ``ni_evt_t`` bits of the captured NI event
                                (when the capture is an NI event, ERR_CAP_KIND reads 7)
0x220 +  ERR_CNT         RO    counters, 16 bits each, saturating: for port ``p`` (0..5)
 4*(8p+k)                       and kind ``k``: 0 header corrected, 1 header uncorrectable,
                                2 payload corrected, 3 payload uncorrectable, 4 route,
                                5 VC mismatch
0x400 -                         (router registers, unchanged)
=======  ===============  ====  =========================================================

* The first event (of any kind except a corrected one, which is only counted) is captured
  until cleared; an event while captured sets overflow. Corrected events never capture.
* Counters count every event and saturate at 0xFFFF (status bit 2 set).
* NI events: ``proto_err``, ``decerr``, ``poison_rsp``, ``discard``, ``timeout``,
  ``late_drop``, counted at ``0x2E0 + 4*k`` (k = bit position from the least significant:
  discard 0, poison_rsp 1, decerr 2, proto_err 3, late_drop 4, timeout 5); any of them except
  ``decerr`` and ``proto_err`` (which are answers to the manager, not faults) captures as kind
  7.
* The node's error flag (capture valid, or overflow) and timeout flag (an NI ``timeout`` event
  seen since the last clear, bit 3 of ERR_STATUS) go on the summary chain.

Summary chain and interrupts
----------------------------

A registered OR chain beside the status chain: each log ORs its error and timeout flags into
the incoming summary and registers it; the last stop's output reaches ``ori_cfg``. Global
registers (register document):

=======  =================  ====  =======================================================
offset   name               type  fields
=======  =================  ====  =======================================================
0x040    IRQ_STATUS         RO    ``[0]`` error summary, ``[1]`` timeout summary (levels
                                  from the chain; cleared by clearing the nodes)
0x044    IRQ_ENABLE         RW    ``[0]`` error, ``[1]`` timeout (reset 0)
0x048    IRQ_TEST           RW    ``[0]`` force the error interrupt, ``[1]`` force the
                                  timeout interrupt (reset 0)
=======  =================  ====  =======================================================

``irq_error_o = (IRQ_STATUS[0] & IRQ_ENABLE[0]) | IRQ_TEST[0]``, likewise ``irq_timeout_o``
with bit 1; both are register outputs in the NoC clock domain (level interrupts). The driver's
service routine reads IRQ_STATUS, walks the nodes' ERR_STATUS through the chain, reads the
captures and clears them.

Error injection
---------------

Per router output port and per NI injection port ``p`` (0..4 router output ports, 5 the NI
injection port), in the log node's range, 32 bytes per port:

=============  ===============  ====  ==================================================
offset         name             type  fields
=============  ===============  ====  ==================================================
0x300 + 32*p   INJ_CTRL         RW    ``[0]`` arm, ``[1]`` every (0: the next flit
                                      only, after which arm clears itself), ``[3:2]``
                                      VC
0x304 + 32*p   INJ_HDR_MASK     RW    bits of the header codeword to flip
0x308 + 32*p   INJ_PL_MASK0     RW    payload codeword bits 31..0 to flip
0x30C + 32*p   INJ_PL_MASK1     RW    payload codeword bits 63..32
0x310 + 32*p   INJ_PL_MASK2     RW    payload codeword bits 95..64
0x314 + 32*p   INJ_PL_MASK3     RW    payload codeword bits 127..96
=============  ===============  ====  ==================================================

The node drives ``ori_pkg::inj_t`` ``{arm, vc, hdr_mask, pl_mask}`` to the router's output
port (``inj_i[p]``) or the NI flit port's injection side; the masks flip bits of a flit of the
chosen VC as it enters the output link register (after encoding at the NI; after correction
and the crossbar at a router), and the unit pulses ``inj_fire_o`` for each flit it flipped, so
the node clears ``arm`` when ``every`` is clear. Masks touch flits only, never the valid or
credit wires; bits beyond the configuration's codeword widths are ignored. The route-table
parity injection of the router specification stays as it is.
