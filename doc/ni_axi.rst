AXI network interfaces
======================

Specification of the manager interface (MI, ``ori_ni_mi``), the subordinate interface (SI,
``ori_ni_si``), their AXI4-Lite variants and the packet layouts they share. The mapping of AXI
channels to message classes follows *TPNoC: An Efficient Topology Reconfigurable NoC
Generator*, section 3.3 (AW and AR on VC2, W on VC1, B and R on VC0); the packet layouts,
ordering rules, tags and every error response are the team's own specification.

Each NI runs in the NoC clock behind its clock-domain crossing and talks to the network through
one ``ori_ni_flit_port`` (network document), whose class channels carry ``ni_flit_t``
``{head, tail, poison, node, payload}``.

Packet layouts
--------------

A layout is a list of fields, least significant first, packed into one bit string; the string
fills the payload of the first flit from bit 0, then the next flit, and so on. Bits past the
layout's end are zero. Widths: ``TagW = 4``, ``SlotW = 4``, ``EpochW = 4``, ``RespW = 2``,
``UserW = Cfg.axi_user_w``, ``AddrW = Cfg.axi_addr_w``, ``FlitW = Cfg.flit_data_w``,
``DataW = Cfg.axi_data_w`` (``DataW = n * FlitW``, ``n >= 1`` a power of two),
``StrbW = DataW / 8``.

``slot`` is the index of the transaction's entry in the MI's outstanding table; ``epoch`` is
that slot's epoch, a 4-bit count that advances each time the slot is reused after its
transaction timed out or was declared lost ("Response identification" below). The SI returns
the ``{slot, epoch}`` of a request in every B and R packet of that transaction.

Request (VC2), AW or AR:

========  ========  ======================================================
field     width     meaning
========  ========  ======================================================
type      1         0 AW, 1 AR
tag       4         the MI's tag of (direction, AXI ID)
slot      4         the MI's outstanding-table slot of the transaction
epoch     4         the slot's epoch
len       8         AxLEN
size      3         AxSIZE
burst     2         AxBURST
lock      1         AxLOCK
cache     4         AxCACHE
prot      3         AxPROT
qos       4         AxQOS
user      UserW     AxUSER
addr      AddrW     AxADDR
========  ========  ======================================================

AW and AR alike: 71 bits with the shipped widths (``UserW = 1``, ``AddrW = 32``), two flits on
the edge fabric and three on the hub. AxREGION is not carried; the SI drives it to zero.

Write data (VC1): a head flit, the strobe flits if any, then the beats.

* Head flit payload, least significant first: ``tag`` (4), ``slot`` (4) and ``epoch`` (4) of
  its AW, ``beats_m1`` (4, beats minus one), ``partial`` (1: strobe flits follow), ``user``
  (UserW, WUSER of the first beat); the rest zero.
* Strobe flits, only when ``partial``: the strobes of all beats concatenated, beat 0 in the least
  significant bits, ``ceil(beats * StrbW / FlitW)`` flits. A burst whose strobes are all ones
  sets ``partial = 0`` and costs no strobe flit.
* Beats: ``n`` flits per beat, low part of WDATA first.

Write response (VC0), one flit: ``type`` (1, 0 = B), ``tag`` (4), ``slot`` (4), ``epoch`` (4),
``resp`` (2), ``user`` (UserW).

Read data (VC0): a head flit then the beats.

* Head flit payload: ``type`` (1, 1 = R), ``tag`` (4), ``slot`` (4), ``epoch`` (4), ``resp``
  (2, RRESP of every beat of this packet), ``beats_m1`` (4), ``last`` (1: this packet ends the
  burst), ``first`` (4: the burst beat index, 0 to 15, of the packet's first beat), ``user``
  (UserW). ``24 + UserW`` bits: one flit on both fabrics.
* Beats: ``n`` flits per beat, low part of RDATA first.
* A burst may travel as several R packets: an RRESP change inside a burst, or beats of another
  ID interleaved by the subordinate, ends the packet and starts a new one; ``last`` is set only
  on the final packet. The SI sets ``first`` from its count of the beats it has received for
  the transaction, so each packet names the positions of its beats in the burst.

Packet sizes on the edge fabric: AR 2 flits, AW 2; W ``1 + beats`` (``+1`` or ``+2`` strobe
flits); B 1; R ``1 + beats``. On the hub: AR 3, AW 3; W ``1 + beats`` (plus strobe flits); B 1;
R ``1 + beats``.

W-to-AW pairing: an AW and its W packet travel on different VCs, and the network may discard
either of them. The W packet carries the ``{slot, epoch}`` of its AW, and the SI pairs a W
packet with the AW of the same source node and slot, taking equal epochs as the proof that they
belong together (an AW and a W of one slot but different epochs belong to different
transactions: the older one's partner was lost). The MI never reuses a slot while that slot's
transaction is outstanding, so at most one transaction per ``{source, slot}`` is live at a
time. The SI side (pending-write store indexed by ``{source, slot}``, the hold of a W that
overtook its AW, stale entries) is specified in the subordinate interface document ("AXI
subordinate interface").

Store-and-forward: a W packet enters the network only when its whole burst is in the MI's W
buffer, an R packet only when its beats are in the SI's R buffer, so packets move at one flit
per cycle and a slow endpoint never holds a network VC.

Manager interface (MI)
----------------------

An AXI4 subordinate port facing a manager.

.. code-block:: systemverilog

   module ori_ni_mi #(
     parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
     parameter bit            Lite      = 1'b0,   // AXI4-Lite variant
     parameter bit            Axi5      = 1'b0,   // AXI5 poison, data check
     parameter type           axi_req_t = logic,
     parameter type           axi_rsp_t = logic,
     parameter type           ni_flit_t = logic
   ) (
     input  logic                                   clk_i,
     input  logic                                   rst_ni,
     // AXI4 subordinate port (NoC clock side of the clock crossing)
     input  axi_req_t                               axi_req_i,
     output axi_rsp_t                               axi_rsp_o,
     // NI flit port, indexed by ori_pkg::msg_class_e
     output logic              [NumClasses-1:0]     inj_valid_o,
     input  logic              [NumClasses-1:0]     inj_ready_i,
     output ni_flit_t          [NumClasses-1:0]     inj_flit_o,
     input  logic              [NumClasses-1:0]     ej_valid_i,
     output logic              [NumClasses-1:0]     ej_ready_o,
     input  ni_flit_t          [NumClasses-1:0]     ej_flit_i,
     // Node registers (address regions)
     input  ori_pkg::node_req_t                     node_req_i,
     output ori_pkg::node_rsp_t                     node_rsp_o,
     // Timeout timebase (ori_cfg): one-cycle tick and the limit in ticks (0: off)
     input  logic                                   timeout_tick_i,
     input  logic              [TimeoutW-1:0]       timeout_limit_i,
     // Quiesce (level, from the clock crossing's fence) and its acknowledge (level)
     input  logic                                   quiesce_req_i,
     output logic                                   quiesce_ack_o,
     // Nothing outstanding or buffered, no timer running (NI clock gate)
     output logic                                   idle_o,
     // Performance events and quiesce status (counter node)
     output ori_pkg::mi_perf_t                      perf_o,
     output ori_pkg::ni_stat_t                      stat_o,
     // Events for counters and error logs
     output ori_pkg::ni_evt_t                       evt_o
   );

Address decode
~~~~~~~~~~~~~~

16 regions ``{base, limit, dest, enable}`` at 4 KiB granularity, reset to ``Cfg.addr_map``.
``base`` and ``limit`` are page numbers: ``PageW = AddrW - 12`` bits (20 on the shipped 32-bit
addresses), ``limit`` inclusive, in ``Cfg.addr_map`` as in the node registers. A request whose
page ``addr[AddrW-1:12]`` lies in ``[base, limit]`` of an enabled region goes to ``dest``; the
lowest matching index wins. Only the start address of a burst is decoded: an AXI4 burst never
crosses a 4 KiB boundary (an INCR burst that would is answered SLVERR, see below; WRAP and FIXED
bursts stay inside their aligned container), so every beat of a legal burst lies in the page,
and the region, of its start address. A region of ``n`` pages covers ``n * 4 KiB`` bytes, from
byte ``base * 4096`` to byte ``limit * 4096 + 4095``; ``base > limit`` matches nothing.
A miss is answered locally with DECERR: its W beats are consumed, a read gets ``len + 1`` beats
with RLAST on the last, each with RRESP DECERR; the local response comes only after all earlier
transactions of the same AXI ID and direction have completed (the local responder counts as a
destination of its own in the same-ID rule below).

Node registers: region ``i`` at ``0x000 + 16 * i``:

======  ====================  =================================================================
offset  field                 meaning
======  ====================  =================================================================
``+0``  ``base[PageW-1:0]``   first page of the region; bits 31 to ``PageW`` read 0, writes to
                              them are ignored
``+4``  ``limit[PageW-1:0]``  last page of the region (inclusive); bits above as for ``base``
``+8``  ``enable[31]``,       region enable and destination router; the other bits read 0
        ``dest[4:0]``
======  ====================  =================================================================

The driver reprograms regions only while the MI is quiet. A write of a destination that is not
an SI answers ``err`` and is not applied.

The driver's region functions take and return byte addresses: ``ori_noc_set_region`` requires
``base`` aligned to 4 KiB and ``limit`` the last byte of a page (``limit & 0xFFF == 0xFFF``),
answers ``ORI_NOC_EINVAL`` without a node access otherwise, and writes ``base >> 12`` and
``limit >> 12``; ``ori_noc_get_region`` returns ``base = page << 12`` and
``limit = (page << 12) | 0xFFF``. The shipped reset maps (configuration package), in pages: on the edge fabric region ``i`` (0 to 7) is pages
``[i * 0x10000, i * 0x10000 + 0xFFFF]`` (256 MiB at ``i * 256 MiB``) to router ``8 + i``; on
the sensor hub regions 0, 1 and 2 are pages ``[0x00000, 0x0FFFF]``, ``[0x10000, 0x1FFFF]`` and
``[0x20000, 0x2FFFF]`` to routers 6, 7 and 3; the other regions are disabled and zero.

Burst legality
~~~~~~~~~~~~~~

Answered locally with SLVERR (never entering the network), after earlier same-ID transactions,
and counted as a protocol error: AxLEN above 15; WRAP with a length other than 2, 4, 8 or 16
beats; AxSIZE above ``log2(StrbW)``; an INCR burst that crosses a 4 KiB boundary; a FIXED burst
longer than 16 beats is covered by the first rule. A WRAP start address that is not aligned to
the transfer size is also SLVERR, and so is the reserved AxBURST value 3. An illegal burst
whose address also misses the map is answered SLVERR. A locally answered write whose WLAST
disagrees with its AxLEN keeps its DECERR or SLVERR and is logged as a protocol error.

Outstanding table and tags
~~~~~~~~~~~~~~~~~~~~~~~~~~

* At most ``Cfg.mi_outstanding`` (16) transactions outstanding, reads and writes together, local
  ones included; a request beyond that waits. Each transaction holds one slot of the outstanding
  table from its issue until its response (B, or the R beat with RLAST) has entered the MI's B or
  R buffer.
* A tag (4 bits) names an active (direction, AXI ID) at this MI; all outstanding transactions of
  one (direction, ID) share its tag, and the tag is free again when the last of them completes.
  A tag entry holds direction, AXI ID, destination (or local) and a count.
* A request whose (direction, ID) is active with a different destination waits at the issue
  stage until the active ones complete (AxREADY falls when the request queue behind it fills);
  same (direction, ID) and destination goes ahead with the same tag. Later requests of the same
  direction wait behind it, in order.
* Each slot holds direction, tag, its order within the tag, ``len``, its epoch, its timer and
  the time stamp of the AXI handshake (for the performance outputs).

Response identification
~~~~~~~~~~~~~~~~~~~~~~~

Each request carries its slot and the slot's epoch; the SI returns both in every B and R packet
of the transaction, and the MI completes exactly that slot. A response is accepted for slot
``s`` only if ``s`` is outstanding in the response's direction, toward the network, has the
response's tag and epoch, and has not been answered by the MI itself; anything else is not
attributable to a live transaction and is dropped (``late_drop`` when the slot's epoch or state
shows a timed-out or lost transaction of that slot, ``discard`` otherwise).

Loss detection. Routes are deterministic, each VC delivers in order, all transactions of one
tag go to one destination, and the SI keeps one AXI ID per tag toward its subordinate, which
returns same-ID responses in order; so per tag, responses reach the MI in the order of their
requests. A response for slot ``s`` of tag ``t`` that arrives while an older slot of tag ``t``
still waits therefore proves that the older slot's response was lost (a packet discarded in the
network for an uncorrectable header, or a response head discarded at the MI as poisoned). The
MI then answers the oldest waiting slot of tag ``t`` at once with SLVERR (a write's B, or a
read's remaining beats up to ``len + 1`` with RLAST on the last), pulses the ``lost_rsp``
event, and repeats until ``s`` is the oldest; only then is the response for ``s`` delivered. The
answers keep the AXI order of tag ``t``. The response that proved the loss stays at the front of
VC0, not taken, until the answers have entered the B or R buffer (a few cycles, plus one per
SLVERR beat of a lost read). Should the lost response still arrive (it cannot, by
the argument above, unless several packets of one burst were split and only some lost), it is
dropped by its slot state.

Late responses. A transaction answered by the timeout keeps its slot, marked as answered,
until the local answer has entered the B or R buffer; a response for it in that time is
dropped. Once the slot is free, a response naming it is dropped because the slot is not
outstanding; once the slot is reused, the reused slot carries the next epoch, and the late
response is dropped because its epoch differs. There are no tag-wide drop marks: a late
response never consumes or completes another transaction, and nothing is left to retire.

Epoch. Per slot a 4-bit count, reset to 0, that advances by one when a slot whose previous
transaction was answered by the MI itself (timeout or lost) is allocated again; a slot whose
previous transaction completed normally keeps its epoch, since no response of that transaction
can still be in the network. Four bits cannot alias in operation: a late response can only
exist after a timeout (a declared loss is exact: its response never comes, see above), and it
aliases only if its slot is reused 16 times, each after a timeout or a loss, while the response
is still in the network. The SI answers every request it has received within its own
subordinate timeout (``SI_TIMEOUT_LIMIT``, below the MI's ``TIMEOUT_LIMIT``: by reset 512
against 1024 ticks of the same timebase), after which it answers SLVERR and fences the
subordinate, answering later requests at once. So a response leaves the SI at most about one
SI limit (twice for a request queued behind a stuck one) after its request arrived, which is
within one MI limit of the MI's timeout, while each reuse after a timeout costs a full MI
limit: the epoch of the slot can advance by at most one or two timeouts while a late response
is in flight. Advances by declared losses need an uncorrectable error per loss; sixteen of them
on one slot inside one timeout window are outside the fault model of the reliability
specification. The integration guide requires ``SI_TIMEOUT_LIMIT`` below ``TIMEOUT_LIMIT``.

Write path
~~~~~~~~~~

* AW goes on VC2 in order of acceptance; W bursts go on VC1 in AW order, as AXI4 requires.
  W beats may arrive at the AXI port before their AW; they are buffered and attributed to AWs
  in order.
* The W buffer, the store-and-forward buffer of the write direction, holds two whole bursts
  (32 beats) behind the clock crossing's W FIFO, which is ``Cfg.cdc_depth`` deep and holds no
  whole burst (architecture, sections 3 and 6).
* A burst whose WLAST comes before beat ``len + 1`` is completed with WSTRB 0 beats; one whose
  WLAST is missing at beat ``len + 1`` has its extra beats consumed up to WLAST and dropped.
  Either case is logged as a protocol error and the B is SLVERR.
* B never precedes the last W handshake of its burst at the MI, in every case: a network B that
  arrives while the MI is still taking extra beats up to a late WLAST is parked (it has its
  reserved B entry) and enters the B buffer once WLAST has been taken; a timeout cannot answer a
  write before its W data have been taken (its timer starts only then), and a local B follows
  the last W beat of its burst.
* B: from VC0, matched by slot and epoch; BID = the tag's AXI ID. A poisoned B flit cannot be
  attributed (its fields are in the poisoned payload): it is discarded and logged, and the
  transaction is resolved by loss detection or by the timeout.

Read path
~~~~~~~~~

* AR goes on VC2. R packets from VC0 are matched by slot and epoch; RID = the tag's AXI ID;
  RRESP from the packet head, SLVERR for a poisoned beat.
* RLAST comes from the beat count against ARLEN: the MI counts the beats it has delivered for
  the slot (``pos``) and sets RLAST on beat ``len + 1``; the ``last`` bit of a packet only says
  that no further packet of the burst follows. Every R packet, not only the one with ``last``,
  is placed by its ``first`` field, and a burst always gets exactly ``len + 1`` beats:

  - a packet with ``first`` above ``pos`` (earlier packets of the burst were lost) is preceded
    by SLVERR beats with zero data until ``pos`` equals ``first``; its own beats then keep
    their positions, so no beat is delivered in a lost packet's position;
  - a packet with ``first`` below ``pos`` (its positions are already answered) or above
    ``len`` is drained and logged as ``discard``;
  - a truncated packet (closed by a poisoned tail before its beats are complete) is completed
    with SLVERR beats: up to ``len + 1`` if it has ``last``, else up to its announced count;
  - a packet with ``last`` whose beats end before beat ``len + 1`` (the subordinate ended the
    burst early with RLAST) is followed by SLVERR beats with zero data up to ``len + 1``;
  - a lost final packet, or all of a burst's packets lost, is completed by loss detection or
    the timeout with SLVERR beats up to ``len + 1``;
  - beats beyond ``len + 1`` are drained and logged as ``discard``.

  So a burst never receives another read's beats, every beat the manager receives with the
  subordinate's RRESP is at the position the subordinate gave it, and RLAST is never early.
* A packet whose head flit is poisoned cannot be attributed: it is discarded and logged; the
  transaction is resolved by a later packet of its burst, by loss detection or by the timeout.

Response buffers and reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

B and R have separate buffers toward the AXI port, and every request reserves its response
before it issues, so that the MI's VC0 ejection always drains at line rate, whatever the manager
does with RREADY and BREADY, and a slow manager never holds VC0 in the network:

* B buffer: ``Cfg.mi_outstanding`` entries. An AW (network or local) issues only with a B entry
  reserved; the reservation is returned at the B handshake on the AXI port.
* R buffer: ``Cfg.mi_rbuf_beats`` beats, in register-file macros through ``ori_tech_ram_2p``
  wherever the wrapper's rule puts them there (at least 1,024 bits and less liberty area than
  flops: both shipped configurations), else in flops. A network AR issues only with its ``len + 1`` beats reserved (and one
  more beat free, for a local beat that takes space in the same cycle); each R handshake on the
  AXI port returns one beat. Every read delivers exactly ``len + 1`` beats (above), and the
  beats of a timeout or loss answer replace the network beats it stands for, so the
  reservation always matches. A locally answered read (DECERR, or SLVERR for an illegal burst,
  which may have up to 256 beats) reserves nothing at issue: each of its beats enters the R
  buffer only while a beat is free, taking it, and it never holds the R buffer's input while
  it waits, so it cannot delay a network response.
* At most ``Cfg.mi_outstanding`` reads, network or local, are issued and not yet completed on
  the AXI port at once (read tokens); this bounds the time-stamp queue of the performance
  outputs.
* So a network B or R beat always finds room, the unpacker takes one flit per cycle from VC0,
  and B and R are independent: a manager that raises RREADY only after BVALID (or the reverse)
  cannot deadlock its interface.

Shipped sizes: ``mi_rbuf_beats`` = 128 on the edge fabric (both routing variants), 8 bursts of
16 beats, so that one manager streaming 16-beat reads with 8 outstanding never waits for a
reservation: its ninth AR comes only after a read has completed on the AXI port, which has
returned its reservation. The requirement's figure (at least 90 % read data utilization at the
400 MHz endpoint clock) is measured by ``top_perf_edge``: 100.0 % read and 100.0 % write data
utilization with the reservation on and ``mi_rbuf_beats`` = 128 (run on the top level with the
subordinate interface of the same packet layouts and quiesce tied off). 128 beats of 85 bits (ID, data, resp,
last, user, and with AXI5 the beat's poison and RDATACHK) are 10,880 bits (two
``fakeregfile_128x64``). On the sensor hub, which has no streaming target, ``mi_rbuf_beats`` =
32 (two bursts; 32 x 45 = 1,440 bits, one ``fakeregfile_32x46``; one bit per beat is the AXI5
field, written 0 and never read without AXI5).

Timeout
~~~~~~~

A shared timebase ticks every ``TIMEOUT_PRESCALE + 1`` NoC cycles (``ori_cfg``, broadcast to
every NI). Each outstanding network transaction counts ticks: a read from its issue, a write
from the cycle its last W flit leaves the MI (for a burst whose WLAST is missing, from the cycle
the MI has taken the extra beats up to WLAST). When its count reaches ``TIMEOUT_LIMIT`` (0
disables the timeout) and it is the oldest transaction of its tag, the MI answers it locally with
SLVERR (a read gets its remaining beats up to ``len + 1`` with RLAST on the last), in order with
the other transactions of its ID, and pulses the ``timeout`` event. A late response is dropped by
slot and epoch ("Response identification") and pulses ``late_drop`` once per response (a B, or
the R packet with ``last``). ``TIMEOUT_LIMIT = 0`` leaves no state behind on any path: there are
no drop marks, timers only run while their slot is outstanding, and a slot is freed by its
response or by loss detection whether or not the timeout is enabled.

Quiesce
~~~~~~~

Four-phase, ``quiesce_req_i`` and ``quiesce_ack_o``, levels in the NoC clock. The request comes
from the clock crossing (``ori_axi_cdc``), which combines the endpoint's qreq pin and the
QUIESCE_REQ register bit and fences the endpoint side first (clock-domain crossing document,
"ori_axi_cdc"):

* Fence (endpoint side, in the crossing): AWREADY and ARREADY held low, and W accepted only for
  AWs already accepted, so that no W beat can be left in the MI's W buffer without its AW across
  an endpoint reset. The crossing raises ``quiesce_req_i`` only once the fence is in effect and
  every request accepted before it is visible at the NoC side.
* MI: with ``quiesce_req_i`` high it keeps taking whatever the crossing still delivers (the fence
  guarantees that this is only what was accepted before it), completes or times out everything
  outstanding, and raises ``quiesce_ack_o`` when nothing is outstanding or buffered: no AW, AR or
  W valid at its AXI port (its W crossing is empty), the W buffer, request queues, packers and
  response buffers empty, no slot taken. The crossing passes the acknowledge to the endpoint
  once its R and B FIFOs have emptied toward the manager (the MI's R crossing is empty).
* ``quiesce_ack_o`` stays high while ``quiesce_req_i`` is high; while it is acknowledged the
  endpoint may be reset. The MI itself never refuses a request: quiesce does not change its
  behaviour, it only reports that it has drained.
* Dropping the request resumes: the crossing lifts the fence, ``quiesce_req_i`` falls, and
  ``quiesce_ack_o`` falls in the next cycle.

A manager that holds RREADY or BREADY low, or that never sends the W data of an accepted AW,
keeps the quiesce from completing; this is its own interface only.

Performance and status outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``perf_o`` (``ori_pkg::mi_perf_t``), registered: ``rd_done`` pulses one cycle after the R
handshake with RLAST on the MI's AXI port, ``wr_done`` one cycle after the B handshake, each
with its latency (``rd_lat``, ``wr_lat``) in NoC cycles from the AR or AW handshake on the MI's
AXI port to that last handshake, saturating at ``2^LatW - 1``. Every completed transaction
counts, local ones (DECERR, SLVERR) and timed-out ones included. Latency is taken from time
stamps of a free-running ``LatW + 4``-bit cycle counter: exact, with saturation, for latencies
below ``2^(LatW+4)`` cycles; a transaction that takes longer is reported modulo that.

``stat_o`` (``ori_pkg::ni_stat_t``): ``quiesce_req`` and ``quiesce_ack`` as the ports;
``fenced`` and ``fenced_rsp`` are 0 (SI fields).

``idle_o``: nothing outstanding or buffered and no timer running: no slot taken, W buffer,
W order queue, request queues, compare hold register and decode stages, request packer, local
responder, B and R
buffers and the parked B empty, no response packet in progress at the unpacker, no event
pending, no AXI valid at the port; combinational from registers and the port's valid inputs. It
is meant for the NI clock gate, which must also wake on a flit at the ejection channels; the
gate's enable takes that, and with the link layer a changed link word at the NI flit port
(its ``link_wake_o``), as arrival terms (integration guide, "Clock gating").

AXI4-Lite MI
~~~~~~~~~~~~

``Lite = 1``: single beats, ID 0 toward the network (AXI4-Lite has no ID); AxLEN, AxSIZE and
AxBURST are taken as one beat of the full data width, INCR. Everything else as for AXI4; an AR
reserves one beat.

AXI5 poison and data check
~~~~~~~~~~~~~~~~~~~~~~~~~~

Architecture, "AXI5 poison and data check". An AXI4 interface carries the AXI5 extensions when its
endpoint's bit ``Cfg.axi5[r]`` is set (``ori_pkg::ep_axi5``; legal only on ``EpMiAxi4`` and
``EpSiAxi4``, checked by ``cfg_is_legal``). ``Axi5`` is a shape parameter of the NI (``ori_ni_mi``,
``ori_ni_si``) and of the partitions around it; ``ori_noc`` gives it per position as
``ori_pkg::ep_axi5(Cfg, r)``. Shipped: on every AXI4 interface of the edge fabric (``EdgeCfg``,
``EdgeYxCfg``: MIs 0 - 7, SIs 8 - 11 and 14 - 15); off on the AXI4-Lite interfaces and on the whole
sensor hub.

Fields (``ORI_TYPEDEF_AXI``, widths from the bundle's parameters; ``ori_pkg::axi_poison_w``,
``axi_datachk_w``, ``axi_addrchk_w``):

==============  ==========================  ================================================
field           width                       meaning
==============  ==========================  ================================================
``w.poison``    ``ceil(DataW / 64)``, >= 1  WPOISON, bit ``g``: bytes ``8g .. 8g+7`` poisoned
``r.poison``    as ``w.poison``             RPOISON
``w.datachk``   ``DataW / 8``               WDATACHK, bit ``i`` over byte lane ``i``
``r.datachk``   ``DataW / 8``               RDATACHK
``aw.addrchk``  ``ceil(AddrW / 8)``         AWADDRCHK, bit ``i`` over address byte ``i``
``ar.addrchk``  ``ceil(AddrW / 8)``         ARADDRCHK
==============  ==========================  ================================================

Check bits are odd parity: ``chk[i] = ~^byte[i]``, so that a byte with its check bit has an
odd number of ones; a byte lane or address byte *fails* when ``chk[i] != ~^byte[i]``. The data
check covers every byte lane of every beat whatever its strobes; the address check covers
every byte of AxADDR (a last partial byte is taken with its bits above ``AddrW`` as zero).
Parity generators and checkers are ``ori_parity`` cells (common cells document), one per byte.

Poison in the network is per beat: a beat is poisoned when any of its poison bits is set or
any of its lanes fails, and every flit of a poisoned beat travels with header ``poison`` set
(reliability, §8 of the architecture: later ports neither log it nor change it). At the egress
a poisoned beat drives every bit of its xPOISON field. Head flits and strobe flits are never
poisoned by an NI; a poisoned head or strobe flit (from an uncorrectable payload in the network)
is handled as without AXI5.

MI with ``Axi5`` (the field names are the MI's AXI port):

* W: a beat with any ``w.poison`` bit set, or with a failed ``w.datachk`` lane, is stored in
  the W buffer with a poison bit (flops beside the data RAM, read with the beat at its pop)
  and its flits leave with ``poison`` set; its data and strobes travel as received. A beat
  with a failed lane also pulses ``data_chk`` (one per beat, with or without WPOISON); a beat
  with WPOISON alone pulses nothing at the MI (the manager knows). Beats of a local write
  (DECERR, SLVERR) are checked and counted the same way and then consumed.
* AW and AR: a request whose ``addrchk`` fails is not decoded: it is answered SLVERR locally,
  like an illegal burst (its W beats consumed up to WLAST, a read gets ``len + 1`` beats of
  SLVERR with RLAST on the last, after the earlier transactions of its ID), pulses
  ``addr_chk`` once (at the AXI handshake) and neither ``proto_err`` nor ``decerr``. The check
  runs on the request as it enters its queue, beside the region compares; its result is
  stored with the request, so AxREADY and the decode stage keep their timing and the zero-load
  latency is unchanged. Only the address is checked (AxID, AxLEN and the other fields have no
  check bits here).
* R: a beat whose flit arrives poisoned (poisoned by the SI, or by the first port that found
  its payload uncorrectable) leaves with every ``r.poison`` bit set, its data as received and
  RRESP as received (the packet's ``resp``) instead of SLVERR; ``poison_rsp`` still pulses
  once per packet with a poisoned, missing or padded beat. Missing and padded beats (truncated
  packets, positions skipped) stay SLVERR with zero data and ``r.poison`` 0. Local beats
  (DECERR, SLVERR, timeout and loss answers) have ``r.poison`` 0.
* ``r.datachk`` is generated for every beat (network and local) at the input of the R buffer,
  from the beat as the unpacker hands it over (the payload after the ejection port's SECDED
  check and correction), and is stored with the beat in the R buffer: the R buffer RAM and the
  crossing are covered by parity, the flit by SECDED, with no stage between them unprotected.
* Storage: the W buffer's poison flag is one flop per entry; the R buffer's beat grows by
  ``1 + DataW / 8`` bits (76 to 85 bits on the edge fabric, still two ``fakeregfile_128x64``).

MI without ``Axi5`` (AXI4-Lite, the hub, an AXI4 endpoint with the bit clear): ``r.poison`` and
``r.datachk`` are driven 0, ``w.poison``, ``w.datachk`` and ``addrchk`` are ignored, and a poisoned
R beat is SLVERR as before. None of the storage above is built (generate blocks), so such an MI has
the area it had before the extension. The clock crossing (``ori_axi_cdc`` with ``Axi5`` clear) ties
the AXI5 fields to zero at the inputs of its FIFOs in both directions, and the NI ignores the AXI5
fields it receives, so every crossing FIFO bit of those fields is constant and synthesis removes it.
Flops that keep a load but have a constant input (the decode stage's check flag, the AXI5 bits of
the error log's capture record) are removed as constants by synthesis (a flop with a constant input
and no reset, or a reset to that value; Yosys was seen to do so on a small example). The sensor
hub's area was not measured after the change.

Events
------

``ori_pkg::ni_evt_t`` pulses, one cycle each, for the counters and error logs of the register
block: protocol error (illegal burst, WLAST mismatch), DECERR, poisoned response, discarded
unattributable packet, timeout, dropped late response and lost response (``lost_rsp``, one per
slot answered by loss detection). ``sub_timeout`` is an SI event and stays 0 at an MI. With
AXI5 (above): ``data_chk`` (a W beat whose WDATACHK failed, one per beat) and ``addr_chk`` (an
AW or AR whose AxADDRCHK failed, answered SLVERR; one per request); both stay 0 without AXI5.
An AW and an AR that fail in the same cycle give two ``addr_chk`` pulses (the second from the
pending count of ``ori_ni_mi_events``).

Throughput
----------

No interface may limit one manager streaming 16-beat bursts with 8 outstanding: the packer and
unpacker move one flit per NoC cycle, the address decode and tag lookup are pipelined (the
decode's one compare port takes one request per cycle, as the issue stage does over both
directions), the W
buffer holds two whole bursts behind the crossing's ``Cfg.cdc_depth`` beats, and the R buffer
holds the reservations of 8 bursts.

MI microarchitecture
--------------------

This section describes the implementation of ``ori_ni_mi`` (``rtl/ni``, file list
``rtl/ni/ni_mi.f``); the port list and the behaviour above are unchanged. Direction index 0 is
the write (AW) direction and 1 the read (AR) direction throughout.

Modules
~~~~~~~

=========================  =====================================================================
module                     function
=========================  =====================================================================
``ori_ni_mi``              top: wiring of the units below, AXI4-Lite response mapping
``ori_ni_mi_req_front``    AXI4-Lite field mapping, per direction a two-entry AXI queue with
                           the region match vector, burst check, AXI5 address check and
                           handshake time stamp, the compare hold register of an AW, the
                           registered decode stage
``ori_ni_mi_decode``       16 address regions: one compare port, two select ports, node
                           registers
``ori_ni_mi_check``        burst legality, combinational
``ori_ni_mi_issue``        issue stage: lookup inputs, issue check, round robin, response
                           reservation (``ori_ni_mi_resv``), issue events
``ori_ni_mi_tags``         tag table and outstanding table (order within tag, epoch, stamp)
``ori_ni_mi_timeout``      per-slot tick counts and expiry; selection of the slot to answer
                           (timeout or declared loss); delivered-beat counts
``ori_ni_mi_tx``           transmit side: request packer and write-data path, their queue
                           pushes from the issue grant
``ori_ni_mi_req_pack``     request queue and VC2 serializer
``ori_ni_mi_wbuf``         W buffer of 32 beats (two bursts) with segment bookkeeping and the
                           AXI5 poison flags
``ori_ni_mi_wpath``        write-data path: AXI5 W check, W buffer and W packer
``ori_ni_mi_w_pack``       W order queue and VC1 packer, WLAST mismatch handling, W done
``ori_ni_mi_rsp_path``     response side: local responder and response merge, local-beat gate
``ori_ni_mi_local_rsp``    local DECERR and SLVERR responses, timeout and loss answers
``ori_ni_mi_rsp_merge``    response path: unpacker, parked B, merge with the local responses,
                           ID lookup, AXI5 RDATACHK generation, B and R buffers
``ori_ni_mi_rsp_unpack``   VC0 unpacker: slot and epoch match, beat positions, padding, loss
                           detection request, late and unattributable packets
``ori_ni_mi_rsp_queue``    two- or three-input round robin and the output buffer (B or R)
``ori_ni_mi_rbuf``         FIFO of the R buffer in ``ori_tech_ram_2p`` with a prefetch stage
``ori_ni_mi_resv``         B and R reservation counters
``ori_ni_mi_perf``         cycle counter, R time-stamp queue, latency outputs
``ori_ni_mi_quiesce``      quiesce acknowledge, idle and status outputs
``ori_ni_mi_events``       event pulses with saturating pending counts
=========================  =====================================================================

Request path
~~~~~~~~~~~~

* AXI queue: an ``ori_fifo`` of two entries per direction; AxREADY is its not-full flag (a
  register) AND the compare hold register's empty flag (a register). AxREGION is dropped. With
  ``Lite = 1`` the entry is written with ID 0, AxLEN 0, AxSIZE ``log2(StrbW)`` and INCR. The
  region compare (per region ``base <= addr[AddrW-1:12] <= limit`` on ``PageW``-bit page
  numbers, and ``enable``) and the burst check run on the request as it enters the queue; the
  entry stores the 16-bit match vector, the illegal flag and the time stamp (the cycle counter
  of ``ori_ni_mi_perf`` in the handshake cycle) with the request. The driver reprograms regions
  only while the MI is quiet, so a stored vector is never stale.
* Shared compare port: AW and AR share the decoder's one compare port (32 bound compares of
  ``PageW`` bits instead of 64). A request taken alone on its channel is compared in its
  handshake cycle, as before. When an AW and an AR are taken in the same cycle, the AR wins
  the port (it is compared and enters its queue at once) and the AW waits one cycle in the
  compare hold register (its request, illegal flag and handshake time stamp), which has the
  port in the next cycle and then enters the AW queue. While the hold register is full, AxREADY
  of both channels is low, so nothing competes with it: a held AW is compared in the very next
  cycle, and neither channel can starve the other. Its queue had room in the handshake cycle
  and takes no other entry before the held AW, so the AW always finds room (assertions
  ``HoldWriteFindsRoom``, ``QueueWriteFindsRoom``, ``NoTakeWhileHolding``). Cost: the held AW
  reaches its decode register one cycle later (``t+3``), and after such a collision neither
  channel is ready for one cycle; since the issue stage grants one request per cycle over both
  directions, two requests taken together issue in two consecutive cycles either way, and two
  channels streaming together are taken at two requests per two cycles. The zero-load path (a
  request alone on its channel) has no added cycle.
* Decode stage: a priority select of the queue front's match vector gives the lowest matching
  region and its destination, registered with the request as ``{request, dest, local, resp}``.
  A request that fails the burst check is local with SLVERR, also where its address misses;
  otherwise a miss is local with DECERR. The decode register reloads in the cycle its request
  issues, so one request per cycle and direction passes.
* A region write whose destination is not an SI (a constant table of ``ori_pkg::is_si`` over
  ``Cfg.ep``) answers ``err``; an elaboration check requires the same of every enabled reset
  region.
* Issue stage: both decoded requests are looked up in the tag table in parallel. A direction
  may issue when a slot is free, its (direction, ID) has no active tag toward another
  destination (the local responder counts as a destination of its own), its response is
  reserved (``ori_ni_mi_resv``: a B entry for an AW; ``len + 2`` free R beats and a read token
  for a network AR, one compare of the free count against the decode register's ``len``; a read
  token for a local AR), and its next queue
  has room (request queue for a network request, W order queue for every AW, local read queue
  for a local AR). A two-input round-robin (``ori_rr_arb``) grants one direction per cycle. A
  request that may not issue holds the decode register; AxREADY then falls once the AXI queue
  behind it is full, and later requests of that direction wait behind it.
* The issued request takes the lowest free slot (priority select over 16 valid bits) and that
  slot's epoch, advanced by one if the slot's previous transaction was answered by the MI; both
  go into the request packet and the W order entry.
* Zero-load latency: an AW or AR accepted in cycle ``t`` is in the decode register in ``t+2``,
  issues in ``t+2`` and its first flit is offered to the flit port in ``t+3`` (an AW taken in
  the same cycle as an AR: decode register in ``t+3``, see "Shared compare port"). AR and AW are
  both two flits on the edge fabric and three on the hub.

Tag and outstanding tables
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Tag table, 16 entries indexed by tag: direction, AXI ID, destination, local flag (fields
  without reset, written when a free tag is taken), a count of outstanding transactions and a
  head sequence number (reset). A tag is active while its count is nonzero.
* Lookup: one comparator per tag on ``(active, direction, ID)``; at most one matches
  (assertion ``IdMatchOneHot``). A hit with the same destination reuses the tag, a hit with
  another destination is a conflict, no hit takes the lowest free tag. The destination is
  compared per tag beside the ID, and the match selects that result one-hot (AND-OR), so the
  hit and conflict do not wait on an encoded tag index and a multiplexer. A free tag always
  exists while a slot is free, since each active tag holds at least one slot.
* Outstanding table, ``Cfg.mi_outstanding`` slots: valid, epoch and stale (reset); direction,
  tag, sequence, ``len``, local, W error, W done and the time stamp (written at allocation). A
  transaction takes the sequence ``head + count`` of its tag. A slot is the oldest of its tag
  when its sequence equals the tag's head sequence; that flag is a register per slot (head
  flag, reset), so no slot reads its tag's head sequence through a 16-to-1 multiplexer. It is
  set at allocation when the tag has no other transaction outstanding after this cycle's
  completions (a free tag, or a count of one whose slot completes in this cycle), set when the
  slot of the preceding sequence of its tag completes (one compare of tag and sequence per slot
  and completion port), and cleared when the slot completes. An assertion
  (``HeadFlagIsHeadSeq``) checks every valid slot's flag against the sequence compare in
  simulation. The response path and the timeout unit read that flag.
* Completion names the slot (from the response's slot field, or from the local answer); there
  are two completion ports per cycle (B and R), each frees its slot, decrements the tag's count
  and advances its head. A completion always names the oldest slot of its tag (asserted). A slot
  completed by a local answer of a network transaction (timeout or loss) sets its stale bit, so
  its next allocation advances its epoch.
* Lookups read the registered tables: an allocation or completion in cycle ``t`` is seen by the
  lookup in ``t+1``, so back-to-back requests of one ID need no forwarding.

Write path
~~~~~~~~~~

* W buffer: 32 entries (two bursts) of data, strobes, WUSER and last, written whenever WVALID
  is high and the buffer is not full, before or after the AW. WDATA is an ``ori_tech_ram_2p``
  (register-file macros on both shipped configurations: 32 x 32 bits on the hub, 32 x 64 on the
  edge fabric), read with the pop: its registered read output is the packer's beat register
  (below). Strobes, WUSER, last and the segment state stay in flops beside it, since the packer
  reads them ahead of the head (completeness, strobe flits, head-flit WUSER). A segment is the run of beats up to and
  including a WLAST (every beat with ``Lite = 1``). Each entry also holds its index within its
  segment (saturating at 16) and whether every strobe of the segment up to and including it is
  set; a counter holds the number of stored WLAST beats.
* W order queue: an ``ori_fifo`` of ``Cfg.mi_outstanding`` entries ``{slot, epoch, tag, dest,
  len, local, resp}``, written at AW issue. The W packer works on its front entry and keeps the
  buffer head at the start of a segment, so a burst is always the head segment.
* Store-and-forward: with ``len`` from the front entry, the burst is complete when the entry at
  ``head + len`` is stored (its segment index tells whether it still belongs to the head
  segment) or when a WLAST is stored at all (the segment ended early). ``partial`` is the
  inverted all-strobes flag of the entry at ``head + len``, or 1 when the segment ended early;
  a mismatch is an entry at ``head + len`` without WLAST, or an early end. These are
  combinational reads of the flop array at one offset, no search.
* Packet: the head flit ``{tag, slot, epoch, beats_m1, partial, user}`` is offered in the cycle
  the burst is complete; then the strobe flits (``FlitW / StrbW`` beats each; beats past ``len``
  or past the early WLAST read as zero), then ``len + 1`` beats of ``DataW / FlitW`` flits.
  After an early WLAST the remaining beats are sent as zero data (their strobes are zero).
  Without WLAST at beat ``len + 1`` the packer drops the following beats up to WLAST. A mismatch
  sets the W error bit of the transaction's slot at the head flit and pulses ``proto_err``; its
  B is then answered SLVERR.
* Beat register: each beat is popped from the W buffer with the flit before its first flit
  (the head flit, the last strobe flit, or the last flit of the previous beat); the pop is the
  read of the buffer's RAM, whose output register holds the beat while its flits are sent
  (a one-bit register marks a zero beat after an early WLAST), so the next burst's head flit
  follows the tail in the next cycle, as with a beat register of flops.
* W done: the packer signals ``wdone`` with the slot when the burst's W beats have all been
  taken from the buffer: at the tail flit if the burst's WLAST was taken by then, else when the
  dropped extra beats reach WLAST. ``wdone`` sets the slot's W done bit and arms its timer.
  Since the packer finishes one burst before it starts the next, at most one write (the one in
  its drop state) is ever outstanding with its W packet sent but W done clear.
* Local writes: the packer takes the beats up to WLAST and pushes ``{slot, tag, resp}`` into the
  local responder with the last beat, so the local B follows the last W beat. A local write
  whose WLAST is not at beat ``len + 1`` pulses ``proto_err`` and keeps its DECERR or SLVERR.

Response path
~~~~~~~~~~~~~

* Unpacker (VC0, ``ori_ni_mi_rsp_unpack``): a head flit's ``slot`` indexes the outstanding
  table directly (a 16-to-1 multiplexer, no search). The head is *live* when it is unpoisoned,
  its type matches the slot's direction, the slot is valid, toward the network, not answered,
  and has the head's tag and epoch. A live head of the oldest slot of its tag, with no local
  answer of that tag pending, is taken; a live head of a younger slot waits at the front of VC0
  and raises the loss request for its tag (below); any other head is drained to its tail, as
  ``late_drop`` (a B, or an R packet with ``last``, whose slot exists in that direction with the
  head's tag but is answered, free, or of another epoch) or ``discard``.
* B: a live B of the oldest slot is passed to the B merge with its slot, unless the slot's W done
  bit is clear; then it goes into the park register (one entry) and enters the B merge as a
  third source once W done is set. The park register can be full only while the W packer is in
  its drop state for that slot, and no other B can need it then (only that write lacks W done).
* R: at the head the unpacker loads the slot's ``len`` and its delivered-beat count ``pos``
  (per slot, kept in the timeout unit) and compares the head's ``first`` with them (a 5-bit
  compare in the head's cycle, no added cycle): ``first < pos`` or ``first > len`` drains the
  packet (``discard``); ``first > pos`` sends ``first - pos`` SLVERR beats of zero data
  first. Then come the packet's beats (one R beat per beat flit, combinational from the
  ejection channel; low parts registered when a beat spans several flits), each with its
  position; RLAST is ``pos == len``. After RLAST, remaining flits of the packet are drained
  (``discard`` once). A tail before the announced beats are complete continues with SLVERR
  beats up to RLAST (packet with ``last``) or to the announced count; a packet with ``last``
  whose announced beats end before RLAST continues with SLVERR beats up to RLAST. A poisoned
  beat flit makes its beat SLVERR; ``poison_rsp`` pulses once per packet with a poisoned,
  missing or padded beat.
* Loss request: ``lost_req[t]`` is raised for tag ``t`` while a live head of a younger slot of
  ``t`` waits at the front. The timeout unit answers the oldest slot of ``t`` as lost; the
  answer pends (``hold[t]``) until it has entered the B or R buffer, which completes that slot
  and advances the tag's head; the waiting head is then re-evaluated.
* Merge (``ori_ni_mi_rsp_queue``): B from the network, the park register and the local responder
  by round robin per response; R by round robin, a network run (pad beats and packet) keeping the
  channel to its RLAST or packet end, local beats taken one at a time (a local read's beat only
  while a free R beat is counted: it must not hold the channel while it waits). The AXI ID is read from the tag table by tag;
  the B response becomes SLVERR when the slot has its W error bit set. B goes into a flop FIFO of
  ``Cfg.mi_outstanding`` entries, R into the R buffer of ``Cfg.mi_rbuf_beats`` beats
  (``ori_ni_mi_rbuf``: ``ori_tech_ram_2p`` above 4,096 bits, with a two-entry prefetch queue
  that keeps one beat per cycle out of the synchronous read; ``ori_fifo`` otherwise). Their
  ready is never low while a reservation is held (asserted: ``RBufNeverFull``, ``BBufNeverFull``).
* Completion is signalled when a B or an RLAST beat enters its buffer; responses stay in order
  behind that point, so the slot and tag may be reused at once. R beats of different AXI IDs may
  interleave at packet boundaries (AXI4 allows read data interleaving across IDs); beats of one
  ID do not, since a tag is active toward one destination at a time and only its oldest slot
  delivers.
* VC1 and VC2 carry nothing toward an MI; a flit that arrives there is taken and a head pulses
  ``discard``. Nothing is injected on VC0.

Reservation (``ori_ni_mi_resv``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three registered counters: free B entries (reset ``Cfg.mi_outstanding``; minus one at AW issue,
plus one at the B handshake on the AXI port), free R beats (reset ``Cfg.mi_rbuf_beats``; minus
``len + 1`` at network AR issue, minus one per beat of a local read entering the R buffer, plus
one per R handshake) and read tokens (reset ``Cfg.mi_outstanding``; minus one at AR issue, plus
one at the RLAST handshake). The issue check compares the registered counts with the decode
registers' ``len``; a network AR needs ``len + 2`` free beats, so that a local beat admitted in
the same cycle (it needs one free beat, also read from the register) cannot make the count
negative. Updates are seen in the next cycle; one request issues and one local beat enters per
cycle, so nothing over-reserves.

Timeout unit
~~~~~~~~~~~~

* Per slot a 16-bit tick counter, cleared at allocation, incremented on ``timeout_tick_i`` and
  saturating; the expiry ``count >= timeout_limit_i`` (limit not 0) is registered. A network
  read is armed at allocation, a network write at its W done. Local transactions are never
  armed.
* A slot may be answered when it is valid, toward the network, not yet answered, the oldest of
  its tag, the answer register is free, and either it is armed and expired and its tag is not
  busy at the unpacker (no head of that tag at the front of VC0, no R packet of it in progress,
  no B of it parked), or its tag's loss request is raised. The lowest such slot is taken (16
  parallel conditions and a prefix-OR select, no serial search); at most one per cycle.
* Taking it: the answer register is loaded with ``{read, slot, tag, len}``; a read's ``len`` is
  what the network has not delivered (``len - pos`` of the slot). The register pushes into the
  local responder with priority over the issue stage and the W packer, which see ready low in
  that cycle. The slot is marked answered, its tag held, and ``timeout`` or ``lost_rsp`` pulses.
* Hold: network responses of the tag wait at the front of VC0 until the local answer enters its
  buffer, which completes the slot through the normal completion ports. So the answer keeps its
  place in the tag's response order, and an answer cannot coincide with a network response of
  its tag.
* Delivered beats ``pos``: per slot, cleared at allocation, incremented with each network R
  beat of the slot that enters the R buffer.
* Latency: an expiry at a tick is taken one cycle later; the answer is offered to the local
  responder the cycle after that.

Performance, quiesce and idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``ori_ni_mi_perf``: a free-running ``LatW + 4``-bit cycle counter (reset 0). The stamp of the
  handshake cycle travels with the request into its slot. A B entry carries the stamp of its
  slot into the B buffer; an RLAST beat entering the R buffer pushes its slot's stamp into a
  queue of ``Cfg.mi_outstanding`` entries (the read tokens bound it), popped at the RLAST
  handshake. At the B or RLAST handshake the difference to the counter is registered, saturated
  to ``LatW`` bits, into ``perf_o`` with the done pulse.
* ``ori_ni_mi_quiesce``: ``quiesce_ack_o`` is a register: set when ``quiesce_req_i`` is high and
  the MI is idle (``idle_o``), cleared when ``quiesce_req_i`` is low. ``stat_o`` carries the
  request and the acknowledge.
* ``idle_o`` is the AND of the empty flags listed in the specification, all registers, and of
  the AXI valid inputs low.

Events
~~~~~~

``ori_ni_mi_events``: two or three sources of one ``ni_evt_t`` kind in one cycle (illegal burst
at issue and WLAST mismatch in the W packer; discards on VC0, VC1 and VC2) are held in a 4-bit
pending count per kind and pulsed in the following cycles, one per cycle, so every event reaches
the counters. The count saturates at ``PendMax`` = 15; only more than 15 cycles in a row with
two or more sources of one kind (sustained stray traffic) lose events.

Throughput
~~~~~~~~~~

* Requests: one per cycle over both directions through the issue stage.
* W: one beat per cycle into the W buffer; one flit per cycle into the flit port, with no idle
  cycle between packets (beat register above). A burst of 16 full-strobe beats costs 17 VC1
  flits (19 with partial strobes on the edge fabric); through the NI flit port the AW (two
  flits on the edge fabric) shares the injection link with the W flits: 19 link flits per
  16-beat write, 16 beats in 19 NoC cycles, above one beat per endpoint cycle at 400 MHz.
* R: one beat per cycle from VC0 into the R buffer and from the R buffer to the AXI port; a
  16-beat packet costs 17 VC0 flits. The reservation does not limit 8 outstanding 16-beat reads
  with the shipped ``mi_rbuf_beats``.

Assertions
~~~~~~~~~~

Elaboration checks on every type parameter width, the configuration (``cfg_is_legal``), the
reset address map fitting ``axi_addr_w`` and naming SIs, ``DataW`` a power-of-two multiple of
``FlitW`` with strobes fitting a flit, the request and response heads fitting their flits.
Concurrent assertions on the tag lookup (one match), allocation on a free slot and a free or hit
tag, completion of a valid slot that is the oldest of its tag, the head flags, the compare hold
register (no handshake while it is full, its queue write finding room), queue pushes only when
ready, B
and R buffers never full while a reservation is held, reservation counters within range, held
valid on every output handshake, W buffer level and pop, a stored beat present at each beat
fetch, the park register taken only when empty, decode-stage issue only when valid, node register
acknowledge timing, saturating event counts, one answer per cycle on a tag that is not on hold,
no network response of a tag on hold, and one-hot selects (issue grant, slot answer). AXI inputs
that the MI relies on (valid held until ready) are written as assumptions.
