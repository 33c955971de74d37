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
fills the payload of the first flit from bit 0, then the next flit, and so on. Widths:
``TagW = 4``, ``RespW = 2``, ``UserW = Cfg.axi_user_w``, ``AddrW = Cfg.axi_addr_w``,
``FlitW = Cfg.flit_data_w``, ``DataW = Cfg.axi_data_w`` (``DataW = n * FlitW``, ``n >= 1`` a
power of two), ``StrbW = DataW / 8``.

Request (VC2), AW or AR:

========  ========  ======================================================
field     width     meaning
========  ========  ======================================================
type      1         0 AW, 1 AR
tag       4         the MI's tag of (direction, AXI ID)
len       8         AxLEN
size      3         AxSIZE
burst     2         AxBURST
lock      1         AxLOCK
cache     4         AxCACHE
prot      3         AxPROT
qos       4         AxQOS
user      UserW     AxUSER
addr      AddrW     AxADDR
wseq      4         AW only: write sequence number (see "Write sequence numbers")
========  ========  ======================================================

AR: 63 bits on both shipped fabrics, one flit on the edge fabric and two on the hub. AW: 67
bits, two flits on the edge fabric and three on the hub. AxREGION is not carried; the SI drives
it to zero.

Write data (VC1): a head flit, the strobe flits if any, then the beats.

* Head flit payload: ``tag`` (4), ``beats_m1`` (4, beats minus one), ``partial`` (1: strobe
  flits follow), ``wseq`` (4, the write sequence number of its AW), ``user`` (UserW, WUSER of
  the first beat); the rest zero.
* Strobe flits, only when ``partial``: the strobes of all beats concatenated, beat 0 in the least
  significant bits, ``ceil(beats * StrbW / FlitW)`` flits. A burst whose strobes are all ones
  sets ``partial = 0`` and costs no strobe flit.
* Beats: ``n`` flits per beat, low part of WDATA first.

Write response (VC0), one flit: ``type`` (1, 0 = B), ``tag`` (4), ``resp`` (2), ``user``.

Read data (VC0): a head flit then the beats.

* Head flit payload: ``type`` (1, 1 = R), ``tag`` (4), ``resp`` (2, RRESP of every beat of this
  packet), ``beats_m1`` (4), ``last`` (1: this packet ends the burst), ``user``.
* Beats: ``n`` flits per beat, low part of RDATA first.
* An RRESP change inside a burst ends the packet and starts a new R packet with the new
  response; ``last`` is set only on the final packet.

Packet sizes on the edge fabric: AR 1 flit, AW 2; W ``1 + beats`` (``+1`` or ``+2`` strobe
flits); B 1; R ``1 + beats``.

Write sequence numbers
~~~~~~~~~~~~~~~~~~~~~~

An AW and its W packet travel on different VCs, and the network may discard either of them (an
uncorrectable header, a route error). So that a lost packet never pairs the other writes of a
source with the wrong data, every MI keeps a 4-bit write counter per destination, incremented
for each AW it sends to that destination; the AW and its W packet carry the value (``wseq``).
The SI keeps ``wseq`` with each pending AW and compares it, at a W head, with the oldest pending
AW of the W's source: ``d = (W.wseq - AW.wseq) mod 16``.

* ``d = 0``: they belong together.
* ``d`` in 1 .. 7 (the W is newer): the AW's own W packet was lost. The AW is issued with
  ``len + 1`` beats of WSTRB 0 and its B is answered SLVERR (event ``poison_rsp``); the W stays
  at the head and is compared with the source's next AW.
* ``d`` in 8 .. 15 (the W is older): its AW was lost. The W packet is drained (event
  ``discard``).
* A W packet held at the head of VC1 for want of its AW for longer than the timeout limit is
  drained (event ``discard``): its AW was lost and no later AW of that source came.

The MI resolves the lost transaction's manager side by its timeout.

Store-and-forward: a W packet enters the network only when its whole burst is in the MI's W
buffer, an R packet only when its beats are in the SI's R buffer, so packets move at one flit
per cycle and a slow endpoint never holds a network VC.

Manager interface (MI)
----------------------

An AXI4 subordinate port facing a manager.

.. code-block:: systemverilog

   module ori_ni_mi #(
     parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
     parameter int unsigned   NodeId    = 0,
     parameter bit            Lite      = 1'b0,   // AXI4-Lite variant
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
     // Events for counters and error logs
     output ori_pkg::ni_evt_t                       evt_o
   );

Address decode
~~~~~~~~~~~~~~

16 regions ``{base, limit, dest, enable}``, reset to ``Cfg.addr_map``; a request whose address
lies in ``[base, limit]`` of an enabled region goes to ``dest``; the lowest matching index wins.
A miss is answered locally with DECERR: its W beats are consumed, a read gets ``len + 1`` beats
with RLAST on the last, each with RRESP DECERR; the local response comes only after all earlier
transactions of the same AXI ID and direction have completed (the local responder counts as a
destination of its own in the same-ID rule below). Node registers: region ``i`` at
``0x000 + 16 * i``: ``+0`` base, ``+4`` limit, ``+8`` ``{enable[31], dest[4:0]}``; 32-bit
addresses; the driver reprograms regions only while the MI is quiet. A write of a destination
that is not an SI answers ``err`` and is not applied.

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

* At most ``Cfg.mi_outstanding`` (16) transactions outstanding, reads and writes together; a
  request beyond that waits.
* A tag (4 bits) names an active (direction, AXI ID) at this MI; all outstanding transactions of
  one (direction, ID) share its tag, and the tag is free again when the last of them completes.
  A tag entry holds direction, AXI ID, destination (or local) and a count.
* A request whose (direction, ID) is active with a different destination waits at the issue
  stage until the active ones complete (AxREADY falls when the request queue behind it fills);
  same (direction, ID) and destination goes ahead with the same tag. Later requests of the same
  direction wait behind it, in order.
* Per tag, responses return in order (the SI keeps one AXI ID per tag), so a B or an R packet
  with tag ``t`` belongs to the oldest outstanding transaction of tag ``t``.
* Each transaction entry holds direction, tag, ``len`` and a timer field (the timeout is part
  of the reliability specification).

Write path
~~~~~~~~~~

* AW goes on VC2 in order of acceptance; W bursts go on VC1 in AW order, as AXI4 requires.
  W beats may arrive at the AXI port before their AW; they are buffered and attributed to AWs
  in order.
* The W buffer holds at least one whole burst (16 beats) behind the clock crossing's W FIFO
  (which holds another), so two bursts are buffered.
* A burst whose WLAST comes before beat ``len + 1`` is completed with WSTRB 0 beats; one whose
  WLAST is missing at beat ``len + 1`` has its extra beats consumed up to WLAST and dropped.
  Either case is logged as a protocol error and the B is SLVERR.
* B: from VC0, matched by tag; BID = the tag's AXI ID. A poisoned B flit cannot be attributed
  (its tag is in the poisoned payload): it is discarded and logged, and the timeout resolves
  the transaction.

Read path
~~~~~~~~~

* AR goes on VC2. R packets from VC0 are matched by tag; RID = the tag's AXI ID; RLAST on the
  final beat of the packet whose ``last`` is set; RRESP from the packet head, SLVERR for a
  poisoned beat.
* A truncated R packet (closed by a poisoned tail before its beats are complete) is completed
  toward the manager: the missing beats with RRESP SLVERR and RLAST in place.
* A packet whose head flit is poisoned cannot be attributed: it is discarded and logged; the
  transaction is resolved by the timeout.

Timeout
~~~~~~~

A shared timebase ticks every ``TIMEOUT_PRESCALE + 1`` NoC cycles (``ori_cfg``, broadcast to
every NI). Each outstanding network transaction counts ticks from its issue; when its count
reaches ``TIMEOUT_LIMIT`` (0 disables the timeout) the MI answers it locally with SLVERR (a
read gets ``len + 1`` beats with RLAST on the last), in order with the other transactions of its
ID, marks its tag to drop one late response, and pulses the ``timeout`` event. A late response
of that tag is dropped (a B, or every beat of the R burst up to the packet with ``last``) and
counted; a drop mark that no response has used is retired after a second limit, so a response
that was lost for good never costs a later transaction its response. A response dropped by
mistake in that window makes its own transaction time out in turn: every case ends in a
reported response.

AXI4-Lite MI
~~~~~~~~~~~~

``Lite = 1``: single beats, ID 0 toward the network (AXI4-Lite has no ID); AxLEN, AxSIZE and
AxBURST are taken as one beat of the full data width, INCR.

Events
------

``ori_pkg::ni_evt_t`` pulses, one cycle each, for the counters and error logs of the register
block: protocol error (illegal burst, WLAST mismatch), DECERR, poisoned response, discarded
unattributable packet, timeout (MI) and dropped late response (MI).

Throughput
----------

No interface may limit one manager streaming 16-beat bursts with 8 outstanding: the packer and
unpacker move one flit per NoC cycle, the address decode and tag lookup are pipelined, and
buffers hold two whole bursts.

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
``ori_ni_mi``              top: issue stage, wiring
``ori_ni_mi_req_front``    AXI4-Lite field mapping, per direction a two-entry AXI queue with
                           the region match vector and burst check, the registered decode stage
``ori_ni_mi_decode``       16 address regions: compare ports, select ports, node registers
``ori_ni_mi_check``        burst legality, combinational
``ori_ni_mi_tags``         tag table and outstanding table
``ori_ni_mi_timeout``      per-slot tick counts, expiry, drop marks, hold of a timed-out tag
``ori_ni_mi_req_pack``     write sequence counters, request queue and VC2 serializer
``ori_ni_mi_wbuf``         W buffer of 16 beats with segment bookkeeping
``ori_ni_mi_w_pack``       W order queue and VC1 packer, WLAST mismatch handling
``ori_ni_mi_local_rsp``    local DECERR and SLVERR responses, timeout answers
``ori_ni_mi_rsp_merge``    response path: unpacker, merge with the local responses, ID lookup
``ori_ni_mi_rsp_unpack``   VC0 unpacker: B and R, poison, truncated, unattributable and late
                           packets
``ori_ni_mi_rsp_queue``    two-input round robin and two-entry output queue (B and R)
``ori_ni_mi_events``       event pulses with saturating pending counts
=========================  =====================================================================

Request path
~~~~~~~~~~~~

* AXI queue: an ``ori_fifo`` of two entries per direction; AxREADY is its not-full flag, a
  register. AxREGION is dropped. With ``Lite = 1`` the entry is written with ID 0, AxLEN 0,
  AxSIZE ``log2(StrbW)`` and INCR. The region compare (per region ``base <= addr <= limit``
  and ``enable``) and the burst check run on the request as it enters the queue; the entry
  stores the 16-bit match vector and the illegal flag with the request. The driver reprograms
  regions only while the MI is quiet, so a stored vector is never stale.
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
  destination (the local responder counts as a destination of its own), and its next queue
  has room (request queue for a network request, W order queue for every AW, local read queue
  for a local AR). A two-input round-robin (``ori_rr_arb``) grants one direction per cycle. A
  request that may not issue holds the decode register; AxREADY then falls once the AXI queue
  behind it is full, and later requests of that direction wait behind it.
* Zero-load latency: an AW or AR accepted in cycle ``t`` is in the decode register in ``t+2``,
  issues in ``t+2`` and its first flit is offered to the flit port in ``t+3``.
* Write sequence numbers: the request packer keeps a 4-bit counter per destination router; an
  AW issued toward the network takes its destination's value, which goes into the AW request
  (after ``addr``) and into the AW's W order entry (for the W head), and increments it. A
  locally answered AW takes no number. An AR is 63 bits (one flit on the edge fabric, two on
  the hub), an AW 67 (two and three); the serializer sends the type's flit count.

Tag and outstanding tables
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Tag table, 16 entries indexed by tag: direction, AXI ID, destination, local flag (fields
  without reset, written when a free tag is taken), a count of outstanding transactions and a
  head sequence number (reset). A tag is active while its count is nonzero.
* Lookup: one comparator per tag on ``(active, direction, ID)``; at most one matches
  (assertion ``IdMatchOneHot``). A hit with the same destination reuses the tag, a hit with
  another destination is a conflict, no hit takes the lowest free tag. A free tag always
  exists while a slot is free, since each active tag holds at least one slot.
* Outstanding table, ``Cfg.mi_outstanding`` slots: valid (reset), direction, tag, sequence,
  ``len`` and a W error bit. A transaction takes the lowest free slot and the sequence
  ``head + count`` of its tag. A slot is the oldest of its tag when its sequence equals the
  tag's head sequence (one comparator per slot); the timeout unit reads that flag.
* Completion: responses of one tag complete in order, so a completion of tag ``t`` frees the
  slot whose tag is ``t`` and whose sequence is the tag's head sequence (one comparator per
  slot), decrements the count and advances the head. Two completion ports per cycle (one B,
  one R; they name different tags since a tag has one direction) and one allocation, which may
  name either of those tags.
* Lookups read the registered tables: an allocation or completion in cycle ``t`` is seen by the
  lookup in ``t+1``, so back-to-back requests of one ID need no forwarding.

Write path
~~~~~~~~~~

* W buffer: 16 entries in flops (data, strobes, WUSER, last), written whenever WVALID is high
  and the buffer is not full, before or after the AW. A segment is the run of beats up to and
  including a WLAST (every beat with ``Lite = 1``). Each entry also holds its index within its
  segment (saturating at 16) and whether every strobe of the segment up to and including it is
  set; a counter holds the number of stored WLAST beats.
* W order queue: an ``ori_fifo`` of ``Cfg.mi_outstanding`` entries ``{slot, tag, dest, len,
  local, resp}``, written at AW issue. The W packer works on its front entry and keeps the
  buffer head at the start of a segment, so a burst is always the head segment.
* Store-and-forward: with ``len`` from the front entry, the burst is complete when the entry at
  ``head + len`` is stored (its segment index tells whether it still belongs to the head
  segment) or when a WLAST is stored at all (the segment ended early). ``partial`` is the
  inverted all-strobes flag of the entry at ``head + len``, or 1 when the segment ended early;
  a mismatch is an entry at ``head + len`` without WLAST, or an early end. These are
  combinational reads of the flop array at one offset, no search.
* Packet: the head flit is offered in the cycle the burst is complete; then the strobe flits
  (``FlitW / StrbW`` beats each; beats past ``len`` or past the early WLAST read as zero),
  then ``len + 1`` beats of ``DataW / FlitW`` flits. After an early WLAST the remaining beats
  are sent as zero data (their strobes are zero). Without WLAST at beat ``len + 1`` the packer
  drops the following beats up to WLAST. A mismatch sets the W error bit of the transaction's
  slot at the head flit and pulses ``proto_err``; its B is then answered SLVERR. The head flit
  carries ``{tag, beats_m1, partial, wseq, user}``.
* Beat register: each beat is taken from the W buffer into a register with the flit before its
  first flit (the head flit, the last strobe flit, or the last flit of the previous beat), and
  its flits are sent from the register. So the last beat of a burst leaves the buffer one cycle
  before the tail flit, the W buffer takes the next burst's 16th beat in the tail cycle (its
  ready is a registered not-full flag), and the next burst is complete when the tail has gone:
  its head flit follows the tail in the next cycle. Without the register the 16-entry buffer
  held only 15 beats of the next burst at that point, which cost one idle cycle per packet.
* The tail flit of a network write marks its slot for the timeout (the W data have left).
* Local writes: the packer takes the beats up to WLAST and pushes ``{tag, resp}`` into the local
  responder with the last beat, so the local B follows the last W beat. A local write whose
  WLAST is not at beat ``len + 1`` pulses ``proto_err`` and keeps its DECERR or SLVERR.

Response path
~~~~~~~~~~~~~

* Unpacker (VC0, inside ``ori_ni_mi_rsp_merge``): a B must be a single unpoisoned flit whose
  tag is active for a network write; a poisoned B is discarded (``discard``) and its write is
  resolved by the timeout. An R head must be unpoisoned and name an active network read tag; its
  ``resp``, ``beats_m1``, ``last`` and ``user`` are registered and the beats follow, one R beat
  per beat flit (combinational from the ejection channel; the low parts are registered when a
  beat spans several flits). A poisoned beat flit makes its beat SLVERR. A tail before the
  announced beats are complete ends the packet: the remaining beats are generated with SLVERR
  and zero data, RLAST in place. A packet with a poisoned head, an inactive or mismatched tag
  or a stray non-head flit is drained to its tail and pulses ``discard``; flits after the
  announced beats are drained the same way. ``poison_rsp`` pulses once per R packet with a
  poisoned or missing beat.
* Late responses: a clean head whose tag has a drop mark is drained; a B, or an R packet with
  ``last``, uses one mark and pulses ``late_drop`` (once per dropped response). A clean head of
  a tag on hold waits at the front of VC0 until the hold clears. ``tag_busy`` names the tag of
  the head at the front of VC0 and of the R packet in progress.
* Merge: B from the network and from the local responder by round robin per response; R by
  round robin per packet (a network R packet or a local burst keeps the channel to its final
  beat). The AXI ID is read from the tag table by tag; the B response becomes SLVERR when the
  completing slot has its W error bit set. Each goes into a two-entry ``ori_fifo`` toward the
  AXI port (registered ready on both sides).
* Completion is signalled when a B or an RLAST beat enters its output queue; responses stay in
  order behind that point, so the tag may be reused at once. R beats of different AXI IDs may
  interleave at packet boundaries (AXI4 allows read data interleaving across IDs); beats of
  one ID do not, since a tag is active toward one destination at a time.
* VC1 and VC2 carry nothing toward an MI; a flit that arrives there is taken and a head pulses
  ``discard``. Nothing is injected on VC0.

Timeout unit
~~~~~~~~~~~~

* Per slot a 16-bit tick counter, cleared at allocation, incremented on ``timeout_tick_i`` and
  saturating; the expiry ``count >= timeout_limit_i`` (limit not 0) is registered. A network
  read is armed at allocation, a network write at its W packet's tail flit, so a timed-out
  write's B never precedes its W data; a write whose W data the manager never sends does not
  time out. Local transactions are never armed.
* A slot may time out when it is valid, armed, expired, not yet answered, the oldest of its tag,
  and its tag is not busy at the unpacker (no head of that tag at the front of VC0, no R packet
  of it in progress), and the answer register is free. The lowest such slot is taken (16 parallel
  conditions and a prefix-OR select, no serial search); at most one per cycle.
* Taking it: the answer register is loaded with ``{read, tag, len}``; a read's ``len`` is what
  the network has not delivered (a per-tag count of network R beats already in the AXI queue
  for the oldest read of the tag). The register pushes into the local responder with priority
  over the issue stage and the W packer, which see ready low in that cycle. The tag gets a drop
  mark (a 5-bit saturating count per tag) and a hold; ``timeout`` pulses.
* Hold: network responses of the tag wait (after a late one has used the mark) until the local
  answer enters its output queue, which completes the slot through the normal completion ports
  and frees the slot and, with the last one, the tag. So the answer keeps its place in the tag's
  response order, and a timeout cannot coincide with a network response of its tag.
* Drop marks: a per-tag age counter restarts at each new mark and counts ticks while marks
  remain; when it reaches the limit, all marks of the tag are retired (each is then at least one
  limit old). A tag that keeps timing out against a destination that never answers saturates
  its count, which only delays the retirement.
* Latency: an expiry at a tick is taken one cycle later; the answer is offered to the local
  responder the cycle after that.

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
  flits (19 with partial strobes on the edge fabric), so in NoC cycles the W channel sustains at
  most 16 of 17 cycles; at the endpoint clock (400 MHz against 500 MHz) this is above one beat
  per endpoint cycle. Through the NI flit port the AW (two flits on the edge fabric) shares the
  injection link with the W flits: 19 link flits per 16-beat write, 16 beats in 19 NoC cycles,
  still above one beat per endpoint cycle.
* R: one beat per cycle from VC0 to the AXI port; a 16-beat packet costs 17 VC0 flits.
* No make target measures the MI's throughput on its own yet; the requirement's figure (90 %
  data-channel utilization at the endpoint clock) is to be measured end to end by the test
  suite.

Assertions
~~~~~~~~~~

Elaboration checks on every type parameter width, the configuration (``cfg_is_legal``), the
reset address map fitting ``axi_addr_w`` and naming SIs, ``DataW`` a power-of-two multiple of
``FlitW`` with strobes fitting a flit. Concurrent assertions on the tag lookup (one match),
allocation on a free slot and a free or hit tag, completion on an active tag of the right
direction finding exactly one slot, queue pushes only when ready, held valid on every output
handshake, W buffer level and pop, a stored beat present at each beat fetch, decode-stage issue
only when valid, node register acknowledge timing, saturating event counts, one timeout per
cycle on a tag that is not on hold, no drop-mark use or completion of a tag in the cycle it
times out, and no network B of a tag on hold. AXI inputs that the MI relies on (valid held until ready) are written as
assumptions.

