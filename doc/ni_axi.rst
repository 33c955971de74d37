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
========  ========  ======================================================

63 bits on both shipped fabrics: one flit on the edge fabric, two on the hub. AxREGION is not
carried; the SI drives it to zero.

Write data (VC1): a head flit, the strobe flits if any, then the beats.

* Head flit payload: ``tag`` (4), ``beats_m1`` (4, beats minus one), ``partial`` (1: strobe
  flits follow), ``user`` (UserW, WUSER of the first beat); the rest zero.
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

Packet sizes on the edge fabric: request 1 flit; W ``1 + beats`` (``+1`` or ``+2`` strobe
flits); B 1; R ``1 + beats``.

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
addresses; the driver reprograms regions only while the MI is quiet.

Burst legality
~~~~~~~~~~~~~~

Answered locally with SLVERR (never entering the network), after earlier same-ID transactions,
and counted as a protocol error: AxLEN above 15; WRAP with a length other than 2, 4, 8 or 16
beats; AxSIZE above ``log2(StrbW)``; an INCR burst that crosses a 4 KiB boundary; a FIXED burst
longer than 16 beats is covered by the first rule. A WRAP start address that is not aligned to
the transfer size is also SLVERR.

Outstanding table and tags
~~~~~~~~~~~~~~~~~~~~~~~~~~

* At most ``Cfg.mi_outstanding`` (16) transactions outstanding, reads and writes together; a
  request beyond that waits.
* A tag (4 bits) names an active (direction, AXI ID) at this MI; all outstanding transactions of
  one (direction, ID) share its tag, and the tag is free again when the last of them completes.
  A tag entry holds direction, AXI ID, destination (or local) and a count.
* A request whose (direction, ID) is active with a different destination stalls (AxREADY low)
  until the active ones complete; same (direction, ID) and destination goes ahead with the same
  tag.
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
* B: from VC0, matched by tag; BID = the tag's AXI ID; a poisoned B flit answers SLVERR.

Read path
~~~~~~~~~

* AR goes on VC2. R packets from VC0 are matched by tag; RID = the tag's AXI ID; RLAST on the
  final beat of the packet whose ``last`` is set; RRESP from the packet head, SLVERR for a
  poisoned beat.
* A truncated R packet (closed by a poisoned tail before its beats are complete) is completed
  toward the manager: the missing beats with RRESP SLVERR and RLAST in place.
* A packet whose head flit is poisoned cannot be attributed: it is discarded and logged; the
  transaction is resolved by the timeout.

AXI4-Lite MI
~~~~~~~~~~~~

``Lite = 1``: single beats, ID 0 toward the network (AXI4-Lite has no ID); AxLEN, AxSIZE and
AxBURST are taken as one beat of the full data width, INCR.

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
  the MI outstanding limit, so it cannot fill (through ``ori_tech_ram_1p`` where it exceeds
  4,096 bits). Per source, W packets arrive in AW order; a W packet is matched to the oldest
  pending AW of its source. A W packet whose AW has not arrived yet is held at the head of the
  VC1 ejection buffer until it arrives, which it must, since VC2 always drains. The AW is issued
  (within 16 outstanding writes) when its W packet is at hand, and its beats follow.
* A poisoned W beat is written with WSTRB 0 and the B is SLVERR. A truncated W packet is
  completed with WSTRB 0 beats. An AW whose head flit is poisoned leaves a discard mark in its
  source's pending-write store, so its W packet is drained; the manager side is resolved by
  the timeout.
* B and R responses of the subordinate go back on VC0 to the source named by the ID's upper
  bits, with the tag of its lower bits.

AXI4-Lite SI
~~~~~~~~~~~~

``Lite = 1``: each burst is split into single transfers with the INCR, WRAP or FIXED address
sequence; a write burst returns one B with the worst response (DECERR over SLVERR over OKAY), a
read burst each R beat as it comes; order is kept with a FIFO of {source, tag}. An exclusive
access (AxLOCK) gets OKAY, which tells the manager it failed.

Events
------

``ori_pkg::ni_evt_t`` pulses, one cycle each, for the counters and error logs of the register
block: protocol error (illegal burst, WLAST mismatch), DECERR, poisoned response, discarded
unattributable packet.

Throughput
----------

No interface may limit one manager streaming 16-beat bursts with 8 outstanding: the packer and
unpacker move one flit per NoC cycle, the address decode and tag lookup are pipelined, and
buffers hold two whole bursts.
