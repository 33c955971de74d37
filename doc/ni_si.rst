AXI subordinate interface
=========================

Specification and microarchitecture of the subordinate interface (SI, ``ori_ni_si``) and its
AXI4-Lite variant. The packet layouts it shares with the manager interface are in the AXI
network interface document ("Packet layouts"); the team's own specification, like every
error response here.

Subordinate interface (SI)
--------------------------

An AXI4 manager port facing a subordinate.

.. code-block:: systemverilog

   module ori_ni_si #(
     parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
     parameter int unsigned   NodeId    = 8,
     parameter bit            Lite      = 1'b0,
     parameter type           axi_req_t = logic,
     parameter type           axi_rsp_t = logic,
     parameter type           ni_flit_t = logic
   ) (
     input  logic                                   clk_i,
     input  logic                                   rst_ni,
     // AXI4 manager port (NoC clock side of the clock crossing)
     output axi_req_t                               axi_req_o,
     input  axi_rsp_t                               axi_rsp_i,
     // NI flit port
     output logic              [NumClasses-1:0]     inj_valid_o,
     input  logic              [NumClasses-1:0]     inj_ready_i,
     output ni_flit_t          [NumClasses-1:0]     inj_flit_o,
     input  logic              [NumClasses-1:0]     ej_valid_i,
     output logic              [NumClasses-1:0]     ej_ready_o,
     input  ni_flit_t          [NumClasses-1:0]     ej_flit_i,
     // Timeout timebase (ori_cfg), for a W packet whose AW never comes
     input  logic                                   timeout_tick_i,
     input  logic              [TimeoutW-1:0]       timeout_limit_i,
     // Events
     output ori_pkg::ni_evt_t                       evt_o
   );

* Outgoing AXI ID = ``{source node, tag}`` (``node_w + 4`` bits, at most ``Cfg.axi_id_w``;
  checked at elaboration). One manager's same-ID transactions keep one ID at the subordinate,
  which keeps them ordered; responses are routed back by their ID alone (source = upper bits,
  tag = lower 4 bits).
* Reads: an AR is issued while fewer than ``Cfg.si_outstanding`` (16) reads are outstanding.
  R beats are collected in the R buffer (two whole bursts) and sent as R packets; an RRESP
  change inside a burst starts a new packet.
* Writes: AWs always drain from VC2 into the pending-write store, one FIFO per source sized to
  the MI outstanding limit, so it cannot fill (in ``ori_tech_ram_2p`` where it exceeds 4,096
  bits; the flow maps it to the platform's register-file macro, one read and one write port). Per source, W packets arrive in AW order; a W packet is matched to the oldest
  pending AW of its source. A W packet whose AW has not arrived yet is held at the head of the
  VC1 ejection buffer until it arrives, which it must, since VC2 always drains. The AW is issued
  (within 16 outstanding writes) when its W packet is at hand, and its beats follow.
* The SI takes a W packet's head from VC1 only when its W buffer has room for the whole burst,
  so a W packet, once its head is taken, drains from the network at one flit per cycle; W
  packets behind it wait in the network while the subordinate withholds WREADY.
* A poisoned W beat is written with WSTRB 0 and the B is SLVERR. A truncated W packet is
  completed with WSTRB 0 beats. An AW whose head flit is poisoned leaves a discard mark in its
  source's pending-write store, so its W packet is drained; the manager side is resolved by
  the timeout.
* B and R responses of the subordinate go back on VC0 to the source named by the ID's upper
  bits, with the tag of its lower bits. An R packet also ends where the subordinate interleaves
  beats of another ID. The W head carries the first beat's WUSER, which the SI drives on every
  beat; an R packet's ``user`` is the RUSER of its first beat. A B for a burst with a poisoned
  or missing beat is SLVERR whatever the subordinate answered. A W head whose ``beats_m1``
  differs from its AW's ``len`` is answered SLVERR (the AW's ``len`` is used).
* A request whose head flit is poisoned is treated as the type its received type bit gives.

AXI4-Lite SI
~~~~~~~~~~~~

``Lite = 1``: each burst is split into single transfers with the INCR, WRAP or FIXED address
sequence; a write burst returns one B with the worst response (DECERR over SLVERR over OKAY), a
read burst each R beat as it comes; order is kept with a FIFO of {source, tag}. An exclusive
access (AxLOCK) gets OKAY, which tells the manager it failed. Toward the AXI4-Lite subordinate,
AxSIZE is the full data width and WLAST is 1.

SI microarchitecture
--------------------

This section describes the implementation of ``ori_ni_si`` (``rtl/ni``, file list
``rtl/ni/ni_si.f``). The behaviour is the one specified above ("Packet layouts", "Write sequence
numbers", "Subordinate interface (SI)"); where the specification leaves a choice, the choice
made is stated here. All units run in the NoC clock; control state is reset, datapath registers
are loaded with enables.

.. code-block:: text

   ej VC2 -> ori_ni_si_req_unpack -+-> AR queue ------------------------------+
                                   '-> ori_ni_si_wstore (per-source FIFOs)    |
   ej VC1 -> ori_ni_si_w_unpack <--- oldest AW of the source, wseq compare    |
               |  beats                 | popped AW (t+1)                     v
               '--> ori_ni_si_issue: W queue, AW queue (bypass), AR queue -> AXI AW W AR
                                        | allocation      [ori_ni_si_lite when Lite = 1]
                    ori_ni_si_btrack <--+-------------------------------- AXI B
                    ori_ni_si_rbuf   <----------------------------------- AXI R
   inj VC0 <- ori_ni_si_rsp_pack <- B queue, R descriptors and beats

Internal types are declared once in ``ori_ni_si`` from the configuration and passed down as type
parameters: ``req_t`` is the request packet layout up to ``addr`` (the whole AR, and the AW
without its ``wseq``, which follows ``addr`` in an AW packet), so a request payload is cast, not
re-packed; ``src_req_t`` adds the source node, ``w_beat_t`` is a W beat with its error flag,
``b_rsp_t`` and ``r_desc_t`` carry the response fields to the packer.

The port list is the specification's; ``timeout_tick_i`` and ``timeout_limit_i`` serve only the
W unpacker's wait for a missing AW.

Request unpacker (``ori_ni_si_req_unpack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``ArFlits = ceil($bits(req_t) / FlitW)`` (1 on the edge fabric, 2 on the hub) and ``AwFlits =
  ceil(($bits(req_t) + 4) / FlitW)`` (2 and 3). Flits before the tail are stored in an assembly
  register of ``AwFlits`` flits; at the tail the request is complete, combinational from the
  tail flit. The type bit (bit 0 of the first flit) selects the expected flit count.
* AR: offered to the AR queue (two entries); only a complete AR can hold VC2 (``ej_ready`` low
  while the queue is full). AW: written to the pending-write store in the same cycle with its
  ``wseq``, never refused, so VC2 drains behind any AR that the read limit holds back once the
  reads complete.
* A poisoned flit, or a packet whose flit count differs from its type's (a truncated one), makes
  the request untrusted: an AR is dropped, an AW is stored with the discard mark;
  ``evt_o.discard`` pulses for both. The type bit used is the received one, as specified.

Pending-write store (``ori_ni_si_wstore``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One FIFO per manager interface of the configuration (``ori_pkg::num_mi``; a constant table
  maps the source node to its index), ``Cfg.mi_outstanding`` entries each, all in one array
  addressed ``{source index, slot}`` with the slot rounded up to a power of two. Per source a
  write pointer, a read pointer and a count in flops; no search of the array.
* The array holds ``req_t`` (without ``wseq``). It is an ``ori_tech_ram_2p`` when ``num_mi *
  mi_outstanding * $bits(req_t)`` exceeds 4,096 bits (edge fabric: 8 x 16 x 63 = 8,064 bits; one
  write port for the AWs, one read port for the matches), flops with a registered read otherwise
  (hub: 3 x 16 x 63 = 3,024 bits). A discard-marked AW is not written to the array.
* Beside the array, per slot in flops: AxLEN[3:0], ``wseq`` and the discard mark (9 bits, 1,152
  flops on the edge fabric). The W unpacker reads them combinationally for the oldest entry of
  the head flit's source, so matching a W head needs no RAM access and costs no cycle.
* A push whose source is not a manager interface (only a header corrupted past SECDED can name
  one) would land in another source's FIFO through the index table: it is dropped and pulses
  ``evt_o.discard``.
* A slot is read only after its count (a register) shows it, so the RAM never reads a word in the
  cycle it is written (assertion ``NoReadOfWrittenWord``). The popped AW appears on
  ``aw_valid_o`` one cycle after the pop. Assertions: no push to a full FIFO (``NoOverflow``), no
  pop from an empty one, AxLEN below 16.

W unpacker (``ori_ni_si_w_unpack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* States ``Head``, ``Strb``, ``Data``, ``Fill``, ``Drain``. In ``Head`` the head flit at the
  front of VC1 is compared with the oldest pending AW of its source, ``d = (W.wseq - AW.wseq)
  mod 16`` (a 4-bit subtract against the side flops), and exactly one of these applies:

  =========================================  ================================================
  condition at the W head                    action
  =========================================  ================================================
  AW pending, ``d = 0`` or head poisoned     head taken, AW popped and issued, beats follow
  AW pending, ``d`` in 1 .. 7                AW popped and issued, ``Fill`` with ``len + 1``
                                             WSTRB 0 beats and SLVERR; the head stays
  AW pending, ``d`` in 8 .. 15               head taken and drained, ``discard``; AW stays
  AW pending with the discard mark           head taken and drained, AW popped, no issue
  no AW, ``timeout_limit_i`` ticks waited    head taken and drained, ``discard``
  no AW, source is not an MI                 head taken and drained, ``discard``
  no AW otherwise                            head waits
  =========================================  ================================================

  A poisoned head has no trusted ``wseq``: it is paired with the oldest AW, as before the
  sequence numbers, and answered SLVERR. A discard-marked AW has no trusted ``wseq`` either: it
  takes the next W head of its source. If that AW's own W packet was lost as well, the next W is
  drained in its place and the AW after it is filled with WSTRB 0 (SLVERR): both losses are
  reported, none is paired with the wrong data.
* Issuing (pair or fill) waits until a write slot is free (``slot_avail_i`` from the issue
  unit) and the W queue has ``len + 1`` free entries (``w_free_i``). So every beat of a taken
  burst finds room (assertion ``BeatRoomReserved``), and a subordinate that holds WREADY low
  holds the W head at the front of VC1 but never a packet in the network.
* Wait for a missing AW: a 16-bit count of ``timeout_tick_i`` pulses runs while a head waits in
  ``Head`` with no pending AW of its (MI) source, and restarts with every head. When it reaches
  ``timeout_limit_i`` (0: never) a registered flag drains the head in the next cycle, so the
  limit compare is off the ``ej_ready`` path. Drained after between ``limit - 1`` and ``limit``
  tick periods, the same granularity as the MI timeout.
* The burst length is the AW's (AxLEN from the store): the subordinate sees exactly
  ``len + 1`` beats with WLAST on the last. The head's ``beats_m1`` is compared with it; a
  mismatch answers SLVERR.
* ``partial``: ``(len >> log2(FlitW / StrbW)) + 1`` strobe flits fill a strobe register of 16
  beats; each beat reads its slice. Full strobes otherwise. Beats: ``n = DataW / FlitW`` flits,
  the low parts registered, the beat pushed with its last flit. ``n`` is a power of two with
  ``FlitW / StrbW >= 1`` (checked at elaboration).
* Errors: a poisoned part makes its beat WSTRB 0; a poisoned strobe flit zeroes its strobes; a
  poisoned head zeroes every strobe of the burst and its flits are counted as beats, since the
  ``partial`` bit cannot be trusted; a tail before the last beat leads to ``Fill`` (WSTRB 0
  beats up to ``len``, the partly received beat included); flits after the last beat are drained
  (``Drain``). Any of them, and a fill for a lost W packet, sets the error flag carried on the
  last beat (B SLVERR) and pulses ``evt_o.poison_rsp``.
* No bubble: the head is taken in one cycle and the next flit in the next; the next head follows
  the tail in the next cycle when the W queue has room for its burst.

Issue (``ori_ni_si_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One function builds the AXI address channel of a request for both AW and AR: ID =
  ``{source, tag}`` zero-extended to ``Cfg.axi_id_w``; AxREGION 0; the other fields as carried.
* Reads: ``ar_valid`` is the AR queue's front while fewer than ``Cfg.si_outstanding`` reads are
  outstanding (AR handshake to the R beat with RLAST taken into the R buffer).
* Writes: a write slot is taken at the match (``match_o``) and freed when its B is retired;
  ``slot_avail_o`` is ``count < si_outstanding`` and room in the four-entry AW queue for this AW
  and the one still on its way from the store. An AW that finds the AW queue empty is offered in
  the cycle it leaves the store (bypass) and enters the queue only when not taken; so the AW
  reaches the subordinate one cycle before the first W beat of its burst, and a subordinate
  that raises WREADY after taking the AW streams without a gap between bursts.
* W beats leave through the W queue in match order, which is AW order; they never wait for the
  AW handshake (AXI4 lets a subordinate wait for WVALID before AWREADY). The W queue is an
  ``ori_fifo`` of 18 entries (a whole burst and two beats; 1,350 flops on the edge fabric): up
  to two beats of the previous burst may still be queued when the next head arrives behind a
  zero-wait subordinate, and with 16 entries that head would wait a cycle. ``w_free_o`` is
  ``18 - level``.

Write tracking and B (``ori_ni_si_btrack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A table of ``Cfg.si_outstanding`` entries ``{valid, {source, tag}, err, older}`` is allocated
  (lowest free entry) when the store delivers an AW. ``older`` is the set of valid entries with
  the same ID at allocation; a freed entry's bit is cleared in every ``older`` when it is
  allocated again.
* The W bursts leave in allocation order, so an order queue of entry indices names the entry of
  each burst; the handshake of its last beat records the burst's error flag.
* A B of ID ``x`` belongs to the valid entry of ID ``x`` whose ``older`` set has no valid entry
  (AXI4 keeps the B of one ID in order): one comparison per entry, a one-hot hit (assertion
  ``HitOneHot0``). The B goes to a two-entry B queue with SLVERR when ``err`` is set, else the
  subordinate's BRESP; BUSER as received. Source and tag are the ID's upper and lower bits.

R buffer (``ori_ni_si_rbuf``) and response packer (``ori_ni_si_rsp_pack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Beat queue of 32 beats (two whole 16-beat bursts, RDATA only; ``ori_fifo``, 2,048 bits on the
  edge fabric) and a descriptor queue of four packets.
* Consecutive beats of one ID and one RRESP form a run; a run closes at RLAST, or when a beat of
  another ID or RRESP arrives: that beat waits one cycle (``r_ready`` low) while the open run's
  descriptor is written, then starts a new run. A closed run is one R packet: ``{source, tag,
  resp, beats_m1, last = RLAST seen, RUSER of its first beat}``. Store-and-forward follows: a
  descriptor exists only when all of its beats are buffered.
* The packer arbitrates round-robin (``ori_rr_arb``) between the B queue and the R descriptors
  between packets, then sends the R packet whole (head, ``n`` flits per beat, low part first),
  since the flit port needs a class's packet as consecutive flits. The next head follows the
  tail in the next cycle.

Stray flits and events
~~~~~~~~~~~~~~~~~~~~~~

* VC0 carries nothing toward an SI: its ejection ready is tied high, and a head that arrives
  there pulses ``evt_o.discard``.
* ``evt_o`` is registered. ``poison_rsp`` has one source, the W unpacker. ``discard`` has up to
  three in one cycle (VC2: a poisoned request or an AW from a source that is no MI, one per
  packet; VC1: a drained W packet; VC0: a stray head); those beyond the pulse of the cycle wait
  in a 4-bit pending count and are pulsed in the following cycles. The count saturates at 15,
  so only a flood of more than one discard per cycle for many cycles loses a count.

AXI4-Lite conversion (``ori_ni_si_lite``, ``Lite = 1``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Placed between the SI core (which works as for AXI4) and the AXI port. One splitter
  (``ori_ni_si_lite_split``) per direction, the same module for AW and AR: a split register
  ``{address, len, size, burst, prot}`` and a transfer count; a burst is taken from the core in
  the cycle the previous one's last transfer is accepted, so transfers follow at one per cycle.
  Next address: FIXED the same; INCR the aligned address plus ``2^size``; WRAP the same with the
  bits inside ``(len + 1) * 2^size`` wrapping; computed on the low 12 bits (an INCR burst never
  crosses 4 KiB, a WRAP region is at most 2 KiB).
* Outstanding limit: at most ``Cfg.si_outstanding`` single transfers are outstanding at the
  AXI4-Lite port per direction. A write transfer counts from its AW handshake to its B
  handshake, a read transfer from its AR handshake to its R handshake; at the limit the
  splitter holds AWVALID (ARVALID) low, and a valid once raised stays until its handshake
  (the count rises only with one). Without it a burst of 16 beats per outstanding write would
  put up to 16 x 16 transfers in flight at one AXI4-Lite subordinate.
* Per direction an order FIFO ``{ID, len}`` of ``Cfg.si_outstanding`` entries in the splitter,
  written as the burst is taken. Writes: B responses are counted; the final one gives one B with
  the worst response (DECERR over SLVERR over OKAY). Reads: each R beat goes to the core with
  the FIFO's ID, RLAST on beat ``len + 1``. EXOKAY is returned as OKAY, so an exclusive access
  is answered OKAY.
* Lite port: ID 0, AxLEN 0, AxSIZE the full data width, INCR, no lock, cache, QoS, region or
  user; WLAST 1. The Lite response ID, RLAST and user fields are ignored.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Zero-load, NoC cycles, from the cycle a flit is taken from the flit port or a beat from the AXI
port: AR ``t+1``; AW ``t+1`` after its W head, first W beat ``t+2``; B flit ``t+1`` after the
B; R head ``t+1`` after the last beat of its packet (store-and-forward). An AW packet is two
flits on the edge fabric and three on the hub, so VC2 takes an AW in two (three) cycles. Lite
adds one cycle on AW and AR. The AXI outputs are queue registers except the bypassed AW (store
read data through a multiplexer).

Throughput by construction: every unit takes or sends one flit per cycle and one beat per
cycle, the only per-packet cycle is a W packet's and an R packet's head flit, the W queue holds
a whole burst and two beats, the R buffer two whole bursts and the pending-write store every
outstanding AW. No make target measures the SI alone; the streaming figure of the requirements
is measured on the top bench.
