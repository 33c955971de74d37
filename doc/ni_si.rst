AXI subordinate interface
=========================

Specification and microarchitecture of the subordinate interface (SI, ``ori_ni_si``) and its
AXI4-Lite variant. The packet layouts it shares with the manager interface are in the AXI
network interface document ("Packet layouts"). The pairing, loss, time-out, fence and quiesce
rules here are the team's own specification, like every error response.

Subordinate interface (SI)
--------------------------

An AXI4 manager port facing a subordinate.

.. code-block:: systemverilog

   module ori_ni_si #(
     parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
     parameter bit            Lite      = 1'b0,
     parameter bit            Axi5      = 1'b0,   // AXI5 poison and data check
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
     // Timeout timebase (ori_cfg): one-cycle tick, and the SI's own limit in ticks (0: off)
     input  logic                                   timeout_tick_i,
     input  logic              [TimeoutW-1:0]       sub_timeout_limit_i,
     // Quiesce, four-phase (level request, NoC clock; level acknowledge)
     input  logic                                   quiesce_req_i,
     output logic                                   quiesce_ack_o,
     // Fence clear: one-cycle pulse from the node register (NI_CTRL)
     input  logic                                   fence_clear_i,
     // Status for the node registers, events for counters and error logs, clock-gate hint
     output ori_pkg::ni_stat_t                      stat_o,
     output ori_pkg::ni_evt_t                       evt_o,
     output logic                                   idle_o
   );

``timeout_limit_i`` (the MI's limit) is no longer an SI port: every time limit of the SI is
``sub_timeout_limit_i`` (register SI_TIMEOUT_LIMIT, reset 512 ticks, half the MI's 1024).

Identification and order
~~~~~~~~~~~~~~~~~~~~~~~~

* Outgoing AXI ID = ``{source node, tag}`` (``node_w + 4`` bits, at most ``Cfg.axi_id_w``;
  checked at elaboration). One manager's same-ID transactions keep one ID at the subordinate,
  which keeps them ordered; responses are routed back by their ID alone (source = upper bits,
  tag = lower 4 bits).
* Every request carries the ``{slot, epoch}`` of its MI outstanding-table entry. The SI keeps
  them with each transaction it accepts and returns them in the B packet and in every R packet
  of that transaction.
* A transaction is *accepted* by the SI when it takes a write entry (a W packet paired with its
  AW, or an AW filled for a lost W packet) or a read entry (an AR taken from VC2). The SI holds
  ``Cfg.si_outstanding`` (16) write entries and as many read entries. An entry lives until the
  transaction is answered toward the network.
* Per ID (``{source, tag}``) and direction the SI answers in acceptance order, whoever answers
  (the subordinate, or the SI itself under time-out, fence or quiesce): an answer of the SI
  waits until every earlier accepted transaction of its ID and direction has been answered, and
  a subordinate response waits while an earlier transaction of its ID is still to be answered
  by the SI. So the MI never sees a younger slot of a tag answered before an older one that
  the SI still holds.
* A response of the subordinate belongs to the oldest entry of its ID and direction (AXI4
  order of one ID). A B or R beat whose ID names no entry is taken and dropped.

Reads
~~~~~

* An AR takes a read entry when it is taken from VC2; with all read entries in use it waits at
  the front of VC2. An AR that will be issued waits also for room in the two-entry AR queue.
* R beats are collected in the R buffer (two whole bursts) and sent as R packets,
  store-and-forward. An R packet ends at RLAST, where RRESP changes, where the subordinate
  interleaves beats of another ID, and where the SI's own beats of a transaction follow the
  subordinate's. ``last`` is set only on the packet that ends the burst. The read entry counts
  the beats it has received; the burst ends with the beat that carries RLAST or with beat
  ``len + 1``, whichever comes first (that beat is sent as the last), and the entry retires.
* An R packet's ``user`` is the RUSER of its first beat, and its ``first`` the burst beat
  index of its first beat: the read entry's count of beats received (or, for the SI's own
  beats, answered) before that beat. The MI places every packet of a split burst by it.

Writes: pending-write store and W pairing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per source (manager interface), the MI sends its AWs on VC2 in issue order and its W packets on
VC1 in the same order, and each VC delivers in order; the network may lose a packet of either
(an uncorrectable header), and a W packet may overtake its AW.

* Store: one entry per ``{source MI, slot}``: ``num_mi x mi_outstanding`` entries (an
  elaboration-time table maps the node ID of each MI to a dense index; 8 x 16 on the edge
  fabric, 3 x 16 on the hub). Since an MI holds at most one transaction per slot, the store can
  never overflow. An entry holds the AW request (in ``ori_tech_ram_2p``: register-file macros
  on both shipped configurations) and, in flops, ``{valid, epoch, len}``.
* Order: per source an order FIFO of ``mi_outstanding`` entries records the arrival order of
  that source's AWs as ``{slot, epoch}``, or a *marker* for an AW whose head was poisoned (its
  slot is unknown; it takes its place in the order). An order entry is *current* while the
  store entry of its slot is valid with its epoch, else *stale*; a stale entry at the front of
  an order FIFO is removed (one per cycle and source, no event: its loss was counted when it
  went stale).
* AW arrival: an AW is taken from VC2 in its tail cycle, always, and written in the next cycle
  to the store entry of ``{source, slot}`` and to the back of the source's order FIFO. An AW
  for an occupied entry replaces it: the old entry can only be stale (the MI reuses a slot only
  after its transaction was answered, timed out or declared lost), it is retired and counted
  as a ``discard``. An order FIFO that is full (possible only after more than
  ``mi_outstanding`` lost packets of one source with no W packet of that source getting
  through) takes no entry: the AW is still stored and pairs with its W packet; only a loss of
  its W packet is then not detected by order (the entry stays until its slot is reused).
  A poisoned AW writes a marker and no store entry (``discard``). An AW from a node that is no
  MI, or with a slot at or above ``mi_outstanding``, is dropped (``discard``).
* W pairing: a W packet is paired with its AW by ``{source, slot}`` and proved to belong to it
  by equal epochs. At the front of VC1 a W head ``(k, e)`` of source ``s``, with store entry
  ``S = store[s][k]`` and ``H`` the front of the order FIFO of ``s``, obeys the first rule that
  applies (one decision per cycle; the head stays unless the rule takes it):

  ==  ================================================  ====================================
  #   condition                                         action
  ==  ================================================  ====================================
  1   an AW of ``s`` is being written this cycle, or    wait one cycle (no decision on state
      ``H`` is stale                                    about to change)
  2   ``s`` is no MI, or ``k`` out of range             drain the W packet, ``discard``
  3   head poisoned, ``H`` empty                        wait (W wait timer runs)
  4   head poisoned, ``H`` a marker                     pop ``H``, drain the W, ``discard``
  5   head poisoned, ``H`` current                      pair with ``H``'s AW, every strobe
                                                        zero, B SLVERR (``poison_rsp``)
  6   ``S`` valid, epoch ``e``, ``H`` is ``(k, e)`` or  pair: issue the AW, the beats follow
      empty
  7   ``S`` valid, epoch ``e``, ``H`` current, other    ``H``'s W packet was lost: issue
      slot                                              ``H``'s AW with ``len + 1`` beats of
                                                        WSTRB 0, B SLVERR (``poison_rsp``);
                                                        the head stays
  8   ``S`` valid, epoch ``e``, ``H`` a marker          the poisoned AW's W packet was lost:
                                                        pop ``H`` (no event; counted at the
                                                        AW); the head stays
  9   ``S`` valid, epoch ``e' != e``, W newer           ``S`` is stale: retire it,
      (``(e - e') mod 16`` in 1 .. 7)                   ``discard``; the head stays
  10  ``S`` valid, epoch ``e' != e``, W older           the W packet is stale: drain it,
                                                        ``discard``
  11  ``S`` invalid, ``H`` a marker                     the W packet is taken as the
                                                        poisoned AW's: pop ``H``, drain the
                                                        W, ``discard``
  12  ``S`` invalid, ``H`` current, the head has        the W's AW is taken as lost (a later
      been at the front for the grace of 64 cycles      AW of ``s`` is here and its own is
                                                        not): drain the W, ``discard``;
                                                        ``H`` stays
  13  ``S`` invalid, ``H`` current or empty, the W      drain the W, ``discard``
      wait timer has reached ``sub_timeout_limit_i``
      (not 0)
  14  ``S`` invalid, ``H`` current or empty             wait (W wait timer runs)
  ==  ================================================  ====================================

  The grace of rule 12 covers the usual lead of a W packet over its own AW: a W packet that
  overtakes its AW while the previous W packet of its source was lost finds the lost one's AW
  as ``H`` and waits for its own (then rule 7 fills ``H`` and rule 6 pairs), instead of being
  taken for a W packet whose AW was lost. After the grace, ``H`` appearing (a later AW
  arriving) drains the waiting head at once.

  "Pair" and "issue" (rules 5 to 7) also need a free write entry and, when the write goes to
  the subordinate, room for ``len + 1`` beats in the W queue and room in the AW queue;
  otherwise the head waits. A paired or filled AW leaves the store and the order FIFO.
* Why the rules are safe: without a loss, when a W head of ``s`` is at the front every
  earlier W packet of ``s`` has been handled, so every earlier AW of ``s`` has either been
  consumed or is still on VC2 behind the W's own AW; no later AW of ``s`` can have arrived
  before the W's own. So ``H`` is empty or is the W's own AW (rules 6 and 14), and rules 7, 8,
  11, 12 and 13 never fire. After a loss:

  - a lost AW: its W packet finds ``S`` invalid and waits (14) until a later AW of ``s`` is
    stored and the grace has passed (12: drained) or, with none, until the limit (13:
    drained); the MI answers the transaction by its own timeout;
  - a lost W packet: the next W packet of ``s`` finds its own AW stored behind the lost one's
    (7: filled, SLVERR), also when it overtook its own AW by less than the grace (it waits
    under 14 with ``H`` current); with no later W packet the store entry stays until the MI
    reuses the slot (replaced, ``discard``), and the MI answers the transaction by its own
    timeout;
  - ambiguity: a W packet at the front whose own AW is not stored, with an older AW of its
    source stored, cannot tell "my AW is still coming and the older one's W packet was lost"
    from "my AW was lost and the stored one is later". Rule 12 takes the second after the
    grace. So when a W packet overtakes its own AW by more than the grace while the previous W
    packet of its source was lost, it is drained too, and its AW is filled (7) by the W packet
    after it: both transactions are answered SLVERR, each exactly once. The same holds for a
    clean W packet taken for a poisoned AW's (11).

* No W bubble: the head is taken in one cycle and the next flit in the next; the next head
  follows the tail in the next cycle when the W queue has room for its burst and no AW of the
  same source is being written.
* Wait for a missing AW: while a head waits under rules 3 or 14 a 16-bit count of
  ``timeout_tick_i`` pulses runs; it restarts with every head. When it reaches
  ``sub_timeout_limit_i`` the head is drained (13; for rule 3 likewise). With
  ``sub_timeout_limit_i = 0`` a W packet whose AW was lost, with no later AW of its source to
  prove the loss, is never drained: it holds the front of this SI's VC1, and so every W packet
  toward this subordinate, until an AW of that source arrives (which may be never); the
  managers' writes behind it are answered by the MIs' timeouts.
* The SI takes a W packet's head only when its W queue has room for the whole burst, so a W
  packet, once its head is taken, drains from the network at one flit per cycle.
* The burst length is the AW's ``len``: the subordinate sees exactly ``len + 1`` beats with
  WLAST on the last; a W head whose ``beats_m1`` differs is answered SLVERR. The W head
  carries the first beat's WUSER, which the SI drives on every beat. A poisoned W beat is
  written with WSTRB 0 and the B is SLVERR; a truncated W packet is completed with WSTRB 0
  beats; flits after the last beat are drained; each answers SLVERR (``poison_rsp``).

VC2 always drains
~~~~~~~~~~~~~~~~~

The W-before-AW hold (rules 3 and 14) relies on the AW reaching the SI. Proof that VC2 always
drains toward an SI:

1. An AW is taken in its tail cycle whatever the state: the store has an entry for every
   ``{source, slot}``, so it cannot be full; an occupied entry is replaced; a full order FIFO
   only skips the order entry. Nothing on the AW path waits for VC1, VC0 or the subordinate.
2. An AR waits only for a read entry and, if it is to be issued, for AR queue room. A read
   entry is freed when its transaction is answered: by the subordinate's RLAST, or by the SI
   itself (time-out, fence, quiesce). R beats go into the R buffer and leave on VC0, which
   always drains at the MIs (each MI reserves R-buffer space before it issues an AR), and the
   SI's own answers need no subordinate. The AR queue drains into the subordinate, or is
   flushed by the fence.
3. So with ``sub_timeout_limit_i`` not 0, while all read entries are in use, either the
   subordinate hands over R beats (each read it completes frees an entry) or it makes no read
   progress and the fence answers every read within the limit plus one tick period; either
   way an entry frees and VC2 moves. With the limit 0 a subordinate that keeps 16 reads
   unanswered holds a complete AR at the front of VC2; that is the only case in which VC2
   toward an SI stops.

By the same argument VC1 moves whenever a write entry is free; write entries are freed by the
subordinate's B or by the SI's own answers, within the limit when it is not 0.

Subordinate time-out and fence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Each entry of a transaction that goes to the subordinate counts ``timeout_tick_i`` pulses
  (16 bits, saturating) from its acceptance (a write from its pairing, a read from the AR
  taken from VC2, so a subordinate that withholds AWREADY, WREADY, ARREADY, BVALID or RVALID
  is caught alike), but only ticks that end a tick period in which the subordinate made no
  progress in the transaction's direction (no AW, W or B handshake for a write, no AR or R
  handshake for a read). So a transaction that waits while the subordinate serves the ones
  before it does not age, and a loaded subordinate is not taken for a hung one whatever the
  limit; a subordinate that stops in one direction for the limit is caught within the limit
  plus one tick period. When a count reaches ``sub_timeout_limit_i`` (0: never) the
  subordinate is *hung*: ``evt_o.sub_timeout`` pulses once, and the SI sets its fence.
* The price: a subordinate that keeps answering some transactions of a direction while it
  never answers one is not caught while it keeps doing so; that transaction is answered by
  its MI's timeout, and the SI's entry stays until the subordinate falls idle in that
  direction for the limit (then it is fenced).
* Fence (``stat_o.fenced``): at once every transaction still held for the subordinate is
  answered by the SI with SLVERR: the stuck one and every other one outstanding (the
  subordinate is taken to answer none of them): a write gets a B SLVERR, a read gets its
  remaining beats (``len + 1`` minus those already received) with RRESP SLVERR, zero data and
  RLAST on the last, per ID in order. While fenced:

  - every later request is answered SLVERR by the SI (below, "answered by the SI"), its W
    packet drained, so nothing backs up into the shared links;
  - nothing is issued to the subordinate: the AW, W and AR queues toward it are flushed and its
    AXI request valids fall, also a valid not yet handshaken (the port feeds the clock
    crossing's FIFO write ports, where a write not taken has no effect on the endpoint);
  - every B and R beat that the subordinate still sends is taken (BREADY and RREADY high) and
    dropped: it can only belong to a transaction that was answered already;
  - the AXI4-Lite conversion is held in its reset state.
* ``fence_clear_i`` (NI_CTRL, written by software after it has reset the endpoint through the
  quiesce path) clears the fence; requests accepted from then on go to the subordinate again.
  Transactions answered by the fence stay answered; a W packet whose burst was in progress
  when the fence rose is drained to its end even if the fence clears meanwhile. Software must
  not clear the fence before the endpoint is reset: a late response of a subordinate that was
  not reset would complete a later transaction of its ID.
* ``stat_o.fenced`` is the fence flag (NI_STATUS[2]).

Quiesce
~~~~~~~

``quiesce_req_i`` and ``quiesce_ack_o``, four-phase:

1. ``quiesce_req_i`` rises (registered on entry): the SI stops issuing to its subordinate.
   Every request accepted from then on is answered SLVERR by the SI, its W packet drained, so
   the network never backs up. Transactions accepted before go on to the subordinate (also
   those already queued toward it) and complete normally, or time out (which fences).
2. ``quiesce_ack_o`` rises once no accepted transaction is held for the subordinate and the AW,
   W and AR queues toward it are empty: the subordinate has nothing of the SI's outstanding.
   While acknowledged the endpoint may be reset; requests go on being answered by the SI.
3. ``quiesce_req_i`` falls: the SI resumes issuing; ``quiesce_ack_o`` falls in the next
   cycle. The fence, if set, stays until ``fence_clear_i``.

Quiesce and the fence are independent; while both hold, the fence rules apply.

Answers of the SI
~~~~~~~~~~~~~~~~~

* A request accepted while fenced or quiesced is answered by the SI: a write with B SLVERR
  (its W packet is paired as usual and its beats dropped), a read with ``len + 1`` beats of
  RRESP SLVERR, zero data, RLAST on the last. The answer keeps the ID order above: it waits
  for earlier transactions of its ID (quiesce: those still at the subordinate). Its B or R
  packets carry the request's ``{slot, epoch}`` like any other.
* ``stat_o.fenced_rsp`` pulses once per transaction answered by the SI (while fenced or
  quiesced, and the transactions answered when the fence rose); NI_FENCED_CNT counts them.
  ``stat_o.quiesce_req`` and ``stat_o.quiesce_ack`` are the registered request and the
  acknowledge (NI_STATUS[0], [1]).
* A write answered by the SI because of a lost W packet (rule 7) is issued to the subordinate
  with WSTRB 0 beats when it is not fenced or quiesced, so the subordinate's B keeps its place
  in the ID order; the B is SLVERR whatever the subordinate answers.

Idle
~~~~

``idle_o`` is 1 when no entry is in use, no flit is offered on any ejection class, the W
unpacker is between packets, the AW, W, AR, B and R queues and buffers are empty, the
response packer is between packets, no event is pending, and ``quiesce_req_i`` equals its
registered copy with the acknowledge settled and ``fence_clear_i`` low. AWs and order entries
waiting in the store for their W packets do not count: they change only when a flit arrives.
Used for the NI clock gate; combinational from registers and those inputs. The gate's enable
takes a flit arriving at the NI flit port and, with the link layer, a changed link word (the
flit port's ``link_wake_o``) as arrival terms (integration guide, "Clock gating").

Events
~~~~~~

``evt_o`` (registered, one-cycle pulses): ``discard`` (a poisoned request; an AW or W from a
node that is no MI; an AW that replaces a stale entry; a drained W packet; a stray VC0 head),
``poison_rsp`` (a burst issued with WSTRB 0 beats for a poisoned, truncated or lost W packet,
or a ``beats_m1`` mismatch), ``sub_timeout`` (the subordinate was found hung and fenced),
``data_chk`` (with AXI5: an R beat of the subordinate whose RDATACHK failed). More
than one ``discard`` in a cycle wait in a 4-bit pending count and are pulsed in the following
cycles; the count saturates at 15.

AXI5 poison and data check
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``Axi5`` (a shape parameter, ``ori_pkg::ep_axi5(Cfg, r)`` of the position ``r`` from
``ori_noc``, AXI4 SIs only; fields, parity rule and the per-beat network poison as in the AXI
network interface document, "AXI5 poison and data check"):

* W: a beat whose data flit arrives poisoned (poisoned at the MI for WPOISON or a failed
  WDATACHK, or by the first port that found its payload uncorrectable) is written with every
  ``w.poison`` bit set, its data as received and its strobes as carried; the B is the
  subordinate's, and the beat is no ``poison_rsp``. A poisoned head (every strobe zero), a
  poisoned strobe flit (the strobes it holds zero), a truncated packet, a lost W packet and a
  ``beats_m1`` mismatch are handled as without AXI5: WSTRB 0 and B SLVERR (``poison_rsp``).
* ``w.datachk`` is generated per beat at the W unpacker from the beat's payload after the
  ejection port's SECDED check and correction, and travels with the beat through the W queue;
  beats the SI makes up (WSTRB 0 beats of a fill or a truncated packet) carry zero data and its
  parity.
* AW and AR: ``addrchk`` is generated at the request unpacker from the checked request's
  address and travels with the request (AR queue; pending-write store RAM and AW queue), so
  that no stage between the flit's SECDED check and the AXI port is unprotected.
* R: a beat whose ``r.poison`` has any bit set, or whose ``r.datachk`` fails on any lane,
  is stored in the R buffer with a poison bit (one more RAM bit per beat) and its flit leaves
  with ``poison`` set; RRESP and the data go on as received (a poisoned beat does not end an
  R packet). A failed data check also pulses ``data_chk`` (one per beat). Beats that the SI
  answers itself (fence, quiesce, time-out) and beats it drops are not checked.

Without ``Axi5`` (AXI4-Lite, the hub, an AXI4 SI with the bit clear) the SI drives
``w.poison``, ``w.datachk`` and ``addrchk`` 0, ignores ``r.poison`` and ``r.datachk``, and a
poisoned W beat is written with WSTRB 0 and answered SLVERR as before; none of the AXI5
storage is built.

Other rules
~~~~~~~~~~~

* A request whose head flit is poisoned is treated as the type its received type bit gives:
  a poisoned AR is dropped (``discard``; the MI's timeout answers it), a poisoned AW writes a
  marker.
* A B for a burst with a poisoned or missing beat is SLVERR whatever the subordinate answered.
* VC0 carries nothing toward an SI: its ejection ready is tied high and a head pulses
  ``discard``. The SI injects only on VC0.

AXI4-Lite SI
~~~~~~~~~~~~

``Lite = 1``: the SI core works as above and a conversion sits between it and the port. Each
burst is split into single transfers with the INCR, WRAP or FIXED address sequence; a write
burst returns one B with the worst response (DECERR over SLVERR over OKAY), a read burst each
R beat as it comes; order is kept with a FIFO of {source, tag} per direction, whose front entry
is a register (the response lookup of the trackers starts from a flop, not from the FIFO's read
multiplexer). An exclusive access (AxLOCK)
gets OKAY, which tells the manager it failed. Toward the AXI4-Lite subordinate, AxSIZE is the
full data width and WLAST is 1. Time-out, fence, quiesce and the SI's answers are those of the
core; while fenced the conversion is held in reset (its queues empty, BREADY and RREADY high).

SI microarchitecture
--------------------

This section describes the implementation of ``ori_ni_si`` (``rtl/ni``, file list
``rtl/ni/ni_si.f``). All units run in the NoC clock; control state is reset, datapath
registers are loaded with enables.

.. code-block:: text

   ej VC2 -> ori_ni_si_req_unpack -+-> ori_ni_si_rtrack (read entries) -> AR queue ----------+
                                   '-> ori_ni_si_wstore (store, order FIFOs)                 |
   ej VC1 -> ori_ni_si_w_unpack <--- rules 1 .. 14, store/order state                        |
               |  beats                 | AW read from the store (t+1)                       v
               '--> ori_ni_si_issue: W queue, AW queue (bypass), AR queue -----> AXI AW W AR
                    ori_ni_si_btrack (write entries, SI's B answers) <--------- AXI B
                    ori_ni_si_rtrack (SI's R answers) -> ori_ni_si_rbuf <------ AXI R
   inj VC0 <- ori_ni_si_rsp_pack <- B queue, R descriptors and beats
   ori_ni_si_ctrl: fence, quiesce, stat_o, idle_o, events    [ori_ni_si_lite when Lite = 1]

Modules
~~~~~~~

==========================  ====================================================================
module                      function
==========================  ====================================================================
``ori_ni_si``               top: types, wiring, stray VC0 flits, AXI4-Lite selection
``ori_ni_si_req_unpack``    VC2 unpacker: AR to the read entries, AW to the store; AXI5
                            AxADDRCHK
``ori_ni_si_wstore``        pending-write store, per-source order FIFOs, side flops
``ori_ni_si_w_unpack``      VC1 unpacker: pairing rules, beats, fill, drain, W wait timer;
                            AXI5 WPOISON and WDATACHK
``ori_ni_si_issue``         AW, W and AR queues toward the subordinate, flush
``ori_ni_si_btrack``        write entries: B lookup, SI's B answers, timers
``ori_ni_si_rtrack``        read entries: R lookup, beat counts, SI's R answers, timers;
                            AXI5 RPOISON and RDATACHK check
``ori_ni_si_timer``         per-entry tick counts and expiry (used by both trackers)
``ori_ni_si_rbuf``          R buffer: runs, descriptors with ``{slot, epoch}``; AXI5 poison
                            bit per beat
``ori_ni_si_rsp_pack``      VC0 packer: B and R packets
``ori_ni_si_ctrl``          fence, quiesce, ``stat_o``, ``idle_o``, event pulses
``ori_ni_si_lite``          AXI4-Lite conversion (with ``ori_ni_si_lite_split``)
==========================  ====================================================================

Internal types are declared once in ``ori_ni_si`` from the configuration and passed down as
type parameters: ``req_t`` is the request packet layout (the whole AW or AR), ``src_req_t``
adds the source node, ``w_beat_t`` is a W beat with its error flag, ``b_rsp_t`` and
``r_desc_t`` carry the response fields, with ``{slot, epoch}``, to the packer.

Request unpacker (``ori_ni_si_req_unpack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``ReqFlits = ceil($bits(req_t) / FlitW)`` for AW and AR alike (71 bits: two flits on the
  edge fabric, three on the hub). Flits before the tail are stored in an assembly register; at
  the tail the request is complete, combinational from the tail flit.
* AR: offered to the read tracker, which takes it when a read entry is free and, for an AR to
  be issued, the AR queue has room; only a complete AR can hold VC2. AW: handed to the store in
  the tail cycle, never refused.
* A poisoned flit, or a packet whose flit count differs from ``ReqFlits`` (a truncated one),
  makes the request untrusted: an AR is dropped, an AW is passed as a marker; ``discard``
  pulses for both.

Pending-write store (``ori_ni_si_wstore``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Write stage: the AW from the unpacker is registered (``{valid, marker, source index, req}``)
  and written from the register in the next cycle: RAM word ``{source index, slot}``, side
  flops ``{valid, epoch, len[3:0]}``, order FIFO of the source. So the store's state changes
  one cycle after the tail and the W unpacker waits (rule 1) while the stage holds an AW of its
  head's source; no RAM word is read in the cycle it is written.
* Array: ``num_mi * 2^clog2(mi_outstanding)`` words of ``req_t`` in an ``ori_tech_ram_2p``
  (one write port for the AWs, one read port for pairs and fills, read one cycle after the
  consume). The wrapper tiles it from register-file macros wherever its rule says so (at least
  1,024 bits and less liberty area than flops): on the edge fabric 128 x 71 = 9,088 bits (two
  ``fakeregfile_128x64``), on the hub 48 x 71 = 3,408 bits (four ``fakeregfile_32x46``, two
  banks of two columns); in simulation without the macro models it is flops with the same
  registered read.
* Side flops ``{valid, epoch, len}`` per word (9 bits, 1,152 flops on the edge fabric); order
  FIFOs in flops, ``mi_outstanding`` entries of ``{marker, slot, epoch}`` per source, pointers
  and counts per source (1,152 flops of entries on the edge fabric). Every source's order front
  and its currency (a 16:1 read of its side flops and an epoch compare) are computed in
  parallel; a stale front is popped in the same cycle for every source. The W unpacker reads
  the side flops at its head's slot and the order front of its head's source through one
  source-indexed multiplexer each; no search.
* Consume (pair or fill) clears the valid flop of the word and pops the order FIFO when the
  word is its front; retire (rule 9) clears the valid flop. The popped AW appears on
  ``aw_valid_o`` one cycle after the consume, with a flag saying whether it goes to the
  subordinate or is answered by the SI.
* Assertions: no order push to a full FIFO, no pop from an empty one, no RAM read of the word
  being written, AxLEN below 16, at most one consume per cycle.

W unpacker (``ori_ni_si_w_unpack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* States ``Head``, ``Strb``, ``Data``, ``Fill``, ``Drain``. In ``Head`` the rules of the table
  above are evaluated combinationally from the head flit, the store's side flops and the order
  front; a one-hot decision vector (assertion) drives ``ej_ready``, the store's consume, pop
  and retire, and the write-entry allocation.
* Per burst a drop flag: set at the pairing when the write is answered by the SI (fenced or
  quiesced), and while the fence is up: the beats are not pushed into the W queue (the flits
  are taken at one per cycle), a fill needs no beats.
* Issuing (pair or fill, not dropped) waits until a write entry is free and the AW queue has
  room (``slot_avail_i``) and the W queue has ``len + 1`` free entries (``w_free_i``), so every
  beat of a taken burst finds room (assertion ``BeatRoomReserved``).
* Wait timer: a 16-bit count of ticks under rules 3 and 14, restarted with every head; the
  limit compare is registered (``expired_q``), so it is off the ``ej_ready`` path. A 7-bit
  count of cycles at the front, saturating at the grace (64), serves rule 12.
* Beats: ``partial``: ``(len >> log2(FlitW / StrbW)) + 1`` strobe flits fill a strobe register
  of 16 beats; ``n = DataW / FlitW`` flits per beat, the low parts registered, the beat pushed
  with its last flit. Errors: a poisoned part makes its beat WSTRB 0; a poisoned strobe flit
  zeroes its strobes; a poisoned head zeroes every strobe of the burst; a tail before the last
  beat leads to ``Fill``; flits after the last beat are drained (``Drain``). Each sets the
  error flag carried on the last beat (B SLVERR) and pulses ``poison_rsp``.

Issue (``ori_ni_si_issue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One function builds the AXI address channel of a request for both AW and AR: ID =
  ``{source, tag}`` zero-extended to ``Cfg.axi_id_w``; AxREGION 0; the other fields as carried.
* AR queue (two entries), AW queue (four entries, bypassed when empty, so the AW reaches the
  subordinate one cycle before the first W beat of its burst) and W queue (a whole burst and
  two beats, 18 entries): only transactions that go to the subordinate enter them; all three
  are flushed (``clr``) while the fence is up.
* ``slot_avail_o``: a write entry is free and the AW queue has room for this AW and the one
  still on its way from the store.

Write tracking and B (``ori_ni_si_btrack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``Cfg.si_outstanding`` entries ``{valid, key = {source, tag}, slot, epoch, err, own,
  older}``, allocated (lowest free entry) when the store delivers an AW. ``own`` = answered by
  the SI: set at allocation for a write answered by the SI, and on every valid entry while the
  fence is up. ``older`` = the valid entries of the same key at allocation; a freed entry's bit
  is cleared in every ``older`` mask when it is allocated again. ``oldest[e]`` = no valid entry
  in ``older[e]``.
* An order queue of entry indices (writes that go to the subordinate) names the entry of each
  W burst; the handshake of its last beat records the burst's error flag.
* Subordinate B of key ``x``: the hit is the valid entry of key ``x`` that is ``oldest`` (one
  comparison per entry, one-hot, assertion). It is taken when the hit is not ``own`` and the B
  queue has room: B = ``{source, tag, slot, epoch}`` of the entry, SLVERR when ``err`` else
  BRESP, BUSER as received; the entry is freed. With the hit ``own`` the B waits (BREADY
  low). While fenced, or with no hit, BREADY is high and the B is dropped.
* SI's B answers: the lowest entry that is valid, ``own`` and ``oldest`` is loaded into an
  answer register; in the next cycle its B SLVERR is pushed into the B queue unless a
  subordinate B is pushed in that cycle, and the entry is freed.
* Timers (``ori_ni_si_timer``): one per entry, held at zero while the entry is free (from its
  valid register, so it starts from zero at allocation), running while the entry is valid and
  not ``own``; a sticky flag of write progress at the port (AW, W or B handshake) in the
  current tick period keeps the tick that ends the period from counting; any expiry raises the
  fence. A tick period runs from the cycle of a tick to the cycle before the next, so a
  handshake in a tick's own cycle counts for the period that tick starts. Timing: the
  handshake (late in the cycle, after the R or B lookup) reaches only the progress flag, and
  the allocation handshake no counter; the counters' next state depends on registers and the
  tick alone.

Read tracking (``ori_ni_si_rtrack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``Cfg.si_outstanding`` entries ``{valid, key, slot, epoch, len, count, own, older}``,
  allocated when an AR is taken from VC2; ``own`` as for writes. ``count`` = beats received.
* Subordinate R beat: the hit is the ``oldest`` valid entry of its key; taken when the hit is
  not ``own`` and the R buffer takes it; the beat goes to the R buffer with the entry's
  ``{slot, epoch}`` and its index ``count``; ``count`` advances; RLAST, or ``count = len``,
  marks the beat last and frees the entry. While fenced, or with no hit, RREADY is high and
  the beat is dropped.
* SI's R answers: an answer register takes the lowest valid, ``own``, ``oldest`` entry with
  its ``count`` and ``len`` and offers SLVERR beats with zero data, each with its index, RLAST
  on beat ``len``, one per cycle in cycles without a subordinate beat; the last one frees the
  entry.
* Timers as for writes, with read progress (AR or R handshake) pausing them.

R buffer (``ori_ni_si_rbuf``) and response packer (``ori_ni_si_rsp_pack``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Beat queue of 32 beats (two whole 16-beat bursts, RDATA only) and a descriptor queue of four
  packets. The beat queue is the store-and-forward buffer of the read direction; the
  crossing's R FIFO in front of it is ``Cfg.cdc_depth`` deep. RDATA is an ``ori_tech_ram_2p``
  (register-file macros on both shipped configurations: 32 x 64 bits on the edge fabric, 32 x
  32 on the hub) with pointers and level in flops. The packer pops each beat with the flit
  before its first one (the head flit, or the last flit of the previous beat); the pop is the
  RAM read, and its output register holds the beat while its flits are sent, so the packet
  still leaves at one flit per cycle and its head flit in the cycle after the descriptor. A
  popped beat was written at an earlier edge (its descriptor follows its last beat), so no word
  is read in the cycle it is written (assertion).
* Consecutive beats of one ``{key, slot, epoch, resp}`` form a run; a run closes at RLAST, or
  when a beat of another run arrives: that beat waits one cycle while the open run's
  descriptor is written. Whether the offered beat belongs to the open run comes from the read
  tracker (``beat_same``): each entry's ``{key, slot, epoch}`` registers are compared with the
  open run's registered key, and the hit (or the answered entry) selects its result, with
  RRESP (SLVERR for an answer) compared alone. The R handshake (RREADY) thus waits on the
  entry lookup and a one-hot select, not on a compare of the selected fields. A closed run is one R packet: ``{source, tag, slot, epoch, resp,
  beats_m1, last = RLAST seen, first = index of its first beat, RUSER of its first beat}``.
* The packer arbitrates round-robin (``ori_rr_arb``) between the B queue and the R descriptors
  between packets, then sends the R packet whole. The next head follows the tail in the next
  cycle.

Control (``ori_ni_si_ctrl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``quiesce_req_i`` registered (``req_q``); ``ack_q`` set when ``req_q`` and nothing is held for
  the subordinate (no valid entry without ``own``, issue queues empty), cleared with ``req_q``.
  ``blocked = req_q | ack_q | fenced_q`` decides at acceptance whether a transaction is
  answered by the SI.
* ``fenced_q`` set by any timer expiry (``sub_timeout`` pulse on the rising edge), cleared by
  ``fence_clear_i``.
* Events registered; ``discard`` (up to three sources a cycle) and ``fenced_rsp`` (a B answer
  and an R answer may end in one cycle) use saturating pending counts.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Zero-load, NoC cycles, from the cycle a flit is taken from the flit port or a beat from the AXI
port: AR ``t+1`` after its tail; AW stored one cycle after its tail; AW on the port ``t+1``
after its W head is paired, first W beat ``t+2``; B flit ``t+1`` after the B; R head ``t+1``
after the last beat of its packet (store-and-forward). A W head of a source waits one cycle
while an AW of the same source is in the store's write stage. Lite adds one cycle on AW and AR.

Throughput by construction: every unit takes or sends one flit per cycle and one beat per
cycle, the only per-packet cycle is a W packet's and an R packet's head flit, the W queue holds
a whole burst and two beats, the R buffer two whole bursts and the store every outstanding AW.
No make target measures the SI alone; the streaming figure of the requirements is measured on
the top bench.
