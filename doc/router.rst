Router
======

Specification of ``ori_router`` (``rtl/router``): a virtual-channel wormhole router with two
pipeline stages, after *TPNoC: An Efficient Topology Reconfigurable NoC Generator*, section
3.2.2. The error behaviour (section "Errors") is the team's own specification; the reference
paper has no error handling.

Parameters and ports
--------------------

.. code-block:: systemverilog

   module ori_router #(
     parameter ori_pkg::cfg_t Cfg       = ori_cfg_pkg::EdgeCfg,
     parameter logic [NumPorts-1:0] PortEn = '1,  // port set: ori_pkg::port_en(Cfg, r)
     parameter type           hdr_t      = logic,
     parameter type           flit_t     = logic,
     parameter type           link_fwd_t = logic,
     parameter type           link_bwd_t = logic
   ) (
     input  logic                                     clk_i,
     input  logic                                     rst_ni,
     // Position straps: ori_strap_pkg::router_strap(Cfg, r), tied by the instance
     input  ori_pkg::strap_t                          strap_i,
     // Input links, indexed by ori_pkg::port_e
     input  link_fwd_t          [NumPorts-1:0]        in_fwd_i,
     output link_bwd_t          [NumPorts-1:0]        in_bwd_o,
     // Output links
     output link_fwd_t          [NumPorts-1:0]        out_fwd_o,
     input  link_bwd_t          [NumPorts-1:0]        out_bwd_i,
     // Node registers (status chain): route table
     input  ori_pkg::node_req_t                       node_req_i,
     output ori_pkg::node_rsp_t                       node_rsp_o,
     // Error events, per input port
     output ori_pkg::err_evt_t  [NumPorts-1:0]        hdr_err_o,
     output ori_pkg::err_evt_t  [NumPorts-1:0]        pl_err_o,
     // Error injection per output port (reliability specification)
     input  ori_pkg::inj_t      [NumPorts-1:0]        inj_i,
     output logic               [NumPorts-1:0]        inj_fire_o,
     // Clock gating and test controls (section "Clock gating")
     input  logic                                     clkgate_en_i,  // CTRL.clkgate_en
     input  logic                                     scan_mode_i,
     input  logic                                     scan_en_i,
     // Performance events, per output port, and the gated-cycle flag (section "Performance
     // events"), for the counter node on the ungated clock
     output ori_pkg::port_perf_t [NumPorts-1:0]        perf_o,
     output logic                                     gated_o,
     // Link layer (link document): receiver events per input port, sender events and
     // counters per output port, control-word injection (fwd_mask at output port p, bwd_mask
     // at the backward word of input port p) and its fire flags; all zero without the layer
     output ori_pkg::link_evt_t  [NumPorts-1:0]        link_rx_evt_o,
     output ori_pkg::link_evt_t  [NumPorts-1:0]        link_tx_evt_o,
     output ori_pkg::link_perf_t [NumPorts-1:0]        link_perf_o,
     input  ori_pkg::link_inj_t  [NumPorts-1:0]        link_inj_i,
     output logic               [NumPorts-1:0]        link_inj_fwd_fire_o,
     output logic               [NumPorts-1:0]        link_inj_bwd_fire_o
   );

``clk_i`` is the ungated NoC clock. ``inj_i``, ``link_inj_i``, ``clkgate_en_i``,
``scan_mode_i`` and ``scan_en_i`` default to zero where an instance leaves them unconnected (no injection, clock
gate always on).

Ports are ``ori_pkg::port_e``: Local 0, North 1 (+y), East 2 (+x), South 3, West 4. A port is
present when ``PortEn`` has its bit set (every instance passes ``ori_pkg::port_en(Cfg, r)`` of
its router index ``r``); the logic of an absent port is not generated, its outputs are zero and
its inputs are ignored.

Position straps. The router's position is not a parameter: ``strap_i``
(``ori_pkg::strap_t``) carries its mesh coordinates ``x`` and ``y``, the phase label of each
input port ``phase[p]`` and the route table's reset entries ``tbl[dst][phase]``, besides the
node and chain indices that the status node reads. Every instance ties it to
``ori_strap_pkg::router_strap(Cfg, r)``, an elaboration-time function of the configuration
and the router index, so all routers of one port set are one module (one layout, one class of
the simulator). The straps are quasi-static: tied to constants, never changing while the
clock runs (assertion ``StrapStable``; ``StrapInMesh`` checks the coordinates of a
dimension-order router). The credit counters of the local
port start at ``Cfg.ni_depth``, those of the other ports at ``Cfg.vc_depth``.

Pipeline
--------

Two stages; a flit that arrives at an input in cycle ``t`` leaves on the output link register at
the end of cycle ``t+1``, so the next router sees it in cycle ``t+2``: 2 cycles per router at
zero load.

**Stage 1 (input module).** In the cycle a flit arrives it is written into its VC buffer, or
bypasses it when that buffer is empty. The flit at the front of each VC (the buffer head, or
the bypassing flit) is visible to:

* route computation, for a head flit of a VC that holds no route;
* VC allocation, for the same head flit;
* switch allocation, for every VC with a flit at its front whose output VC is allocated (or is
  being allocated in this cycle) and whose output VC has a credit.

The winner of each input port is written, with its output port and VC, into that input port's
stage-1 register; its buffer entry is freed and a credit is returned upstream.

**Stage 2 (output module).** Payload check and correction on each stage-1 register, then the
crossbar (switch traversal) selects, per output port, the stage-1 register granted to it, into
the output link register (link traversal).

The header check runs beside route computation on the bits as received; a flit whose header
needed correction does not take part in allocation in the cycle it arrives, is written to the
buffer with the corrected header and competes from the next cycle.

Per-VC state
------------

Each input VC has two small state machines.

Arrival side (decides what happens to an arriving flit):

* ``ExpectHead``: the next flit must start a packet.
* ``InPacket``: a packet is arriving; its source and destination are kept (arrival header
  registers) for the rebuild of a truncated packet.
* ``Drain``: flits are discarded up to and including the next tail (section "Errors").

Departure side (decides what happens to the flit at the front of the VC):

* ``Idle``: the front flit, if any, is a head and needs route computation and VC allocation.
* ``Active``: the route (output port) and output VC are locked by the head flit; body flits
  follow; the tail releases them when it is granted.
* ``Discard``: the head had no route; front flits are removed, credit returned, without being
  forwarded, up to and including the tail.

Non-atomic VC reuse: a buffer may hold the tail of one packet and the head of the next; an
output VC is free again once the previous packet's tail has been granted.

Route computation
-----------------

* Mesh (``RouteXy``, ``RouteYx``): dimension order from the router's coordinates (the straps
  ``x``, ``y``) and the destination's (constants of the configuration,
  ``ori_pkg::coord_x/coord_y``). XY
  corrects x first (East or West) then y (North for +y, South for -y); YX the other way round;
  equal coordinates route to Local.
* Ring and hybrid (``RouteUpdown``): a table ``table[dst][phase]`` per router of
  ``ori_pkg::route_entry_t`` ``{valid, port}`` with one even-parity bit per entry. The phase of a
  head flit is the label of its input port, the strap ``phase[port]``
  (``ori_route_tbl_pkg::in_phase(Cfg.route_tbl, r, port)``); the local port is ``PhaseUp``.
  After reset the table holds its strap entries ``tbl[dst][phase]``
  (``ori_route_tbl_pkg::default_entry(...)``); it is written and read through the node
  register port.
* Route error: a table entry with a parity error or ``valid == 0``, a destination beyond the
  router count, a mesh destination equal to this router where no Local port exists, or an
  output port that is absent or equal to the input port. The head flit is then removed without
  being forwarded (ErrRoute event) and the VC enters ``Discard`` unless the head is also the
  tail.

Torus route computation
~~~~~~~~~~~~~~~~~~~~~~~

Topology ``TopoTorus`` (architecture, "Torus with dateline VCs"): ``mesh_x`` by ``mesh_y``
routers, router ``r`` at ``x = r mod mesh_x``, ``y = r div mesh_x`` (from the constant
coordinate table of ``ori_pkg``, built by counting), with wraparound links in both
dimensions, so every router has North, East, South and West. The route is a function of the
router's own coordinates (the position straps ``x``, ``y``) and the destination's (constants
per destination), ``ori_pkg::torus_route(Cfg, own_x, own_y, dst_x, dst_y)``, evaluated per
destination as on the mesh (no divide or modulo on signals).

Per dimension with ``k`` routers (``k = mesh_x`` for x, ``mesh_y`` for y), own coordinate ``a``
and destination coordinate ``b``, both in ``0 .. k-1``:

* ``dp = (b - a) mod k`` = ``b - a`` if ``b >= a``, else ``b - a + k`` (hops in the positive
  direction);
* ``dp == 0``: the dimension is done;
* ``2 * dp <= k``: positive direction (East for x, North for y). Ties (``2 * dp == k``, the two
  directions equally long) go to the positive direction;
* ``2 * dp > k``: negative direction (West for x, South for y), ``k - dp`` hops.

Dimension order as on the mesh: ``RouteXy`` takes the x step while x is not done, then the y
step, then Local; ``RouteYx`` the other way round. The path is minimal: at most ``floor(k/2)``
hops per dimension, four hops corner to corner on 4x4.

The header is never changed; the route gives the output port and the VC step. The
physical VC of a flit is ``v = c * vc_per_class + s`` for message class ``c`` (the header's
``vc``) and sub-VC ``s``; with ``vc_per_class = 2``, ``s`` is 0 or 1 (flit document,
"Message classes and physical VCs"). The dateline of a dimension is its wraparound link pair, between
coordinates ``k-1`` and ``0``, in either direction; per router and output port
``ori_pkg::torus_dateline(Cfg, own_x, own_y, port)`` is set for East at ``x == mesh_x-1``, West
at ``x == 0``, North at ``y == mesh_y-1`` and South at ``y == 0`` (and never for Local). The
sub-VC of the output VC, for a head flit on input port ``i`` and input sub-VC ``s_in``, routed
to output port ``o``:

===================================================  ======================================
case                                                 output sub-VC
===================================================  ======================================
``o`` is Local (ejection)                            ``s_in`` (the ejection port accepts
                                                     both VCs of a class)
``o`` continues the input's dimension and direction  ``s_in OR dateline(o)``
(``i`` West and ``o`` East, ``i`` East and ``o``
West, ``i`` South and ``o`` North, ``i`` North and
``o`` South)
otherwise: injection (``i`` Local) or a turn into     ``dateline(o)``
the other dimension
===================================================  ======================================

So a packet enters each dimension on sub-VC 0, moves to sub-VC 1 on the dateline link and stays
there to the end of that dimension, starts on sub-VC 0 again after the turn, and ejects on the
sub-VC it arrived on. The output class equals the input class: ``c_out = c_in``. A minimal path
crosses a dimension's dateline at most once, so a sub-VC 1 channel never leads back to the
dateline: within one class and dimension the sub-VC 0 channels form the chain ``0 -> 1 -> ..
-> k-1`` (positive) or ``k-1 -> .. -> 0`` (negative) without the dateline link, the sub-VC 1
channels a chain that starts at the dateline link, and dimension order orders the dimensions:
the channel dependency graph is acyclic (architecture, "Torus with dateline VCs"; the C++ model
checks it). Packets of one class from one source to one destination take one path with one
VC per link, so they stay in order, as on the mesh.

The sub-VC depends only on the input sub-VC (a constant of the input VC), the input port (a
constant of the input unit), the output port and the dateline terms, which are comparisons of
the coordinate straps with constants. So the output VC of every (input VC, output port) pair
is quasi-static like the straps (``ovc_onehot`` of ``ori_router_input``): it settles after
reset, and stage 1 selects the credit and free flags of the output VC with it as a static
multiplexer, off the path from the link; the route's one-hot output port then picks the pair
as on the mesh. With one VC per class the table is the constant ``v``. Likewise the torus
route of each destination is ``ori_pkg::torus_route`` of the straps and the destination's
constant coordinates (sums and compares of the straps with constants, no divide or modulo),
and the path from ``dst_i`` is the mesh's multiplexer. No timing run of the torus was made.

Elaboration checks (``ori_pkg::cfg_is_legal``): ``vc_per_class`` is 1 or 2; the torus has
``vc_per_class = 2``, ``RouteXy`` or ``RouteYx`` and ``mesh_x, mesh_y >= 3`` (with two routers
in a dimension both directions would join the same pair of routers); the physical VC count fits
the VC fields of the error events and injection controls (``ori_pkg::MaxVcW = 3`` bits).

Route errors on the torus are those of the mesh: a destination beyond the router count, a
destination equal to this router without a Local port, or an output port equal to the input
port (which a minimal route never gives for a head that entered from a network port).

Allocation
----------

* VC allocation, separable; the output VC is fixed by the message class and the route: input
  VC ``v`` (class ``c``, sub-VC ``s``) asks for the one output VC of class ``c`` that the route
  gives for its output port (section "Torus route computation"; with ``vc_per_class = 1`` that
  is output VC ``v``), still one candidate per class, so the input stage needs no arbiter. Per
  output VC ``w`` of class ``c`` a round-robin arbiter (``ori_rr_arb``) over the
  ``NumPorts * vc_per_class`` input VCs of class ``c`` (request index ``i * vc_per_class + s``
  for input port ``i``) that ask for it; it grants only a free output VC. Both VCs of a class at
  one input port may ask for the same output VC (a packet continuing on sub-VC 1 and one
  crossing the dateline from sub-VC 0), and the arbiter grants one of them. A granted output VC
  is held by that input VC until its tail is granted in switch allocation. A single-flit packet
  allocates and frees it in the same cycle. With ``vc_per_class = 1`` the arbiter of output VC
  ``v`` has the ``NumPorts`` requests of input VC ``v``, as in the first release.
* Switch allocation, separable and input-first. Per input port, a round-robin among its VCs that
  hold a flit at the front, a route (locked, or computed this cycle for a head), and a credit for
  their output VC (the one the route gives); highest VC priority level first, round-robin among
  equal levels (all equal in this release). The granted flit consumes a credit of, and a tail
  releases, its output VC (not its input VC's index). Then per output port a round-robin among the input ports whose chosen VC
  targets it; requests of VCs that already hold their output VC (non-speculative) win over head
  flits whose VC allocation is in the same cycle (speculative). A speculative grant is used only
  if the VC allocation for it succeeds in the same cycle; otherwise the head retries
  non-speculatively if VC allocation succeeded, or both retry.
* Arbiter pointers advance only on a grant that is used.

Credits and flow control
------------------------

* Per output port and physical VC (``num_vc = 3 * vc_per_class``: VC buffers, credit counters,
  arbiters, link-layer cumulative credits, error-log VC fields and counters are all sized by it)
  an ``ori_credit_counter``; a switch grant consumes a credit; a credit on
  ``out_bwd_i`` is usable in the cycle it arrives.
* Per input VC the router returns one credit on ``in_bwd_o`` for every flit that leaves the
  buffer (switch grant, including bypass) and for every flit it discards (at arrival or in
  ``Discard``). ``in_bwd_o`` is a register output. When two credits of one VC are due in the
  same cycle, the second is kept in a small per-VC count and sent in a later cycle; credits are
  never lost.
* A VC buffer never overflows: an arriving flit always finds space, because the sender held a
  credit; an assertion checks it.
* With ``Cfg.link_retry = 1`` (link document) each output port's credit counters sit in its
  ``ori_link_sender`` and are incremented by the difference of the cumulative counts of a good
  backward word, usable from the next cycle (credit loop 4 cycles, 5 toward an NI ejection
  port); ``credit_avail`` also requires room in the replay buffer. Each input port's
  ``ori_link_receiver`` counts the credits that fall due into cumulative counts, sent in every
  backward word; the per-VC owed count is not needed.

Errors (team specification)
---------------------------

Every input port checks header and payload of every flit.

* Header, as the flit arrives (stage 1), with the one-hot ``valid`` naming the VC:

  - syndrome zero and ``hdr.vc`` equal to the class of the valid VC (``v div vc_per_class``,
    decoded as the OR of each class's valid bits): good;
  - single-bit error: corrected, event ``ErrHdrCorr``; the flit is stored with the corrected
    header codeword and is not allocated in this cycle;
  - uncorrectable (``double``), or a good header whose ``vc`` disagrees with the valid VC's
    class: event
    ``ErrHdrUncorr`` (``ErrVcMismatch`` for the latter); treated as a bad header below.

* Arrival state machine, per VC:

  - ``ExpectHead`` and a good head flit: accepted; to ``InPacket`` unless it is also the tail.
  - ``ExpectHead`` and a bad header: discarded, credit returned; to ``Drain``.
  - ``ExpectHead`` and a good flit without head set: discarded, event ``ErrHdrUncorr`` with
    syndrome zero (unless the header was also corrected); to ``Drain`` unless it has tail set.
  - ``Drain`` and a good flit with head set: draining stops (the lost packet was a single
    flit); the flit is processed as in ``ExpectHead``.
  - ``Drain`` and any other flit: discarded, credit returned; to ``ExpectHead`` if it is a good
    flit with tail set.
  - ``InPacket`` and a good flit: accepted; to ``ExpectHead`` if it is the tail.
  - ``InPacket`` and a bad header: the flit is accepted as the packet's tail, its header
    rebuilt as ``{head 0, tail 1, poison 1, vc, dst, src}`` from the VC's arrival header
    registers and re-encoded, its payload kept as received; to ``Drain`` (the rest of the
    packet is discarded up to its tail, and a good head stops the drain).

  The previous packet still leaving that VC is untouched by any of this: discarding happens at
  arrival and never touches the buffer.

* Payload, in stage 2 on each stage-1 register:

  - single-bit error: corrected in place (data and check bits), event ``ErrPlCorr``;
  - uncorrectable: if the header's poison bit is clear, poison is set and the header re-encoded,
    event ``ErrPlUncorr``; if poison is already set, no event (an earlier port logged it). The
    payload is forwarded as received.

* Route errors: event ``ErrRoute``; see "Route computation".

Each event is reported for one cycle on ``hdr_err_o[port]`` (header and route events) or
``pl_err_o[port]`` (payload events) with the VC from ``valid``, the syndrome, and the SrcID and
DestID as received (corrected where correctable, from the arrival registers for a rebuilt
tail). At most one header-side and one payload-side event per port per cycle. Counters and
first-error registers that consume these events belong to the register and status units.

A good flit with head set that arrives while the VC is ``InPacket`` can only come from an error
of three or more bits; it is not handled in this release (known-issues list).

Route events carry syndrome zero. A route event is registered and reported on ``hdr_err_o`` of
its port in the first cycle, at least one cycle after the head was removed, in which that port
has no arrival event; a further route-error removal on that port waits while a registered route
event is still unreported, so no event is lost.

Link layer (``Cfg.link_retry = 1``, link document, section "Receiver"): before the arrival
state machine sees a flit, the port's ``ori_link_receiver`` checks the forward control word and
the sequence number and detects an uncorrectable payload on the word as received; a flit with
an uncorrectable header (or a ``vc`` field that disagrees with its valid bit), an uncorrectable
payload, a bad control check or an unexpected sequence number is not accepted: it is not
written, wins no grant, returns no credit, changes no arrival state and raises no
``hdr_err_o``/``pl_err_o`` event; the link event reports it and the sender replays it. The
arrival state machine's drain and rebuild and the payload check's poison then act only on
errors that arise after the link check (in a buffer or a stage register). Single-bit errors of
accepted flits are corrected and reported as above.

A head flit requests the switch only while its output VC is free (it is then allocated in the
same cycle, speculatively). A flit that bypasses an empty buffer requests on the link's valid
in its arrival cycle; its grant is used only if the header check finds the header good.

Performance events
------------------

Per present output port ``p``, ``perf_o[p]`` (``ori_pkg::port_perf_t``) carries three event
bits for the counter node of the router position, which registers them on entry and counts
each set bit once per cycle (register specification, counter node). Cycle ``c`` below is a
cycle of the ungated clock ``clk_i``; "grant" means a used switch grant.

* ``flit``: a flit leaves on port ``p``: it is in stage 2 of port ``p`` in cycle ``c`` and
  enters the output link register at the end of ``c`` (it is on ``out_fwd_o[p]`` in
  ``c + 1``). One per flit forwarded, whatever its VC; flits removed without forwarding
  (route error, ``Discard``, arrival discard) never count.
* ``stall``: in cycle ``c`` at least one input VC (of any input port) has a flit at its front
  that is routed to ``p`` and waits at switch allocation for lack of a credit on its output VC
  ``v``: the VC is ``Active`` with ``p`` locked, or it is ``Idle`` with a head routed to ``p``
  without route error while output VC ``(p, v)`` is free; and the credit counter of ``(p, v)``
  is zero with no credit arriving on ``out_bwd_i[p]`` in ``c``. The cycle counts once per
  output port, whatever number of VCs wait. A head whose output VC is held by another packet
  waits for VC allocation, not for a credit, and does not count. The front flit is taken as
  the link presents it (raw valid, before the header check), so a flit that the header check
  corrects or discards in its arrival cycle can count one stall cycle there (error case only).
* ``busy``: port ``p`` carries a flit (``flit``), or one of its output VCs is held by a packet
  in progress (its head was allocated before ``c`` and its tail had not been granted before
  ``c``), or the port has a credit stall (``stall``). This is the busy time of the router-
  utilization probe of *TPNoC: An Efficient Topology Reconfigurable NoC Generator*, section 4.2
  ("Evaluation Harness: Throughput and Latency"), kept per output port; a stalled port counts
  as busy because a packet occupies it.

Bounds that a model can check over any interval of ``N`` cycles, per output port:

* ``flit <= busy <= N`` and ``stall <= busy`` (each event implies ``busy`` in the same cycle);
* ``flit`` equals the number of flits that the model routes through port ``p`` (every flit,
  body and tail included, of every packet whose route leaves the router on ``p``, the Local
  port of the destination router included);
* a lone packet of ``L`` flits in an idle network, with credits available everywhere, gives
  ``flit = busy = L`` and ``stall = 0`` on every output port of its path (at every router
  the head is granted in one cycle and the following flits in the next ``L - 1``; the output
  VC is held from the cycle after the head's grant up to and including the cycle of the tail's
  grant, which with the ``L`` stage-2 cycles gives ``L`` busy cycles), and zero on every other
  port.

The event bits are combinational from router registers (stage-2 select, output VC busy flags)
and from the stage-1 request terms that already exist (front valid, locked or computed route,
free flags, credit available); they add no logic to any path inside the router, and the
counter node's entry register is their only load. Absent ports drive zero. In a cycle whose
clock edge is gated off (``gated_o``) every event bit is zero, since each of them implies a
term of the clock enable (asserted).

Clock gating
------------

Each router has one ``ori_tech_clkgate``; every register of the router (buffers, state
machines, pointers, credit counters, arbiters, link registers, route table, hold counter) runs
on its output, the gated clock. The gate's test enable is ``scan_mode_i | scan_en_i``; its
functional enable is ``en = !clkgate_en_i || active || hold``:

* ``active`` is set in cycle ``c`` when any of these holds:

  - a flit or a credit arrives: a valid bit on ``in_fwd_i[p]`` or a credit on ``out_bwd_i[p]``
    of any present port, the Local port included;
  - a VC buffer is occupied, a stage-1 register or a stage-2 crossbar select is valid, or an
    output link register holds a flit (its valid bits are set);
  - an output VC is held, or an input VC is in ``Active`` or ``Discard``;
  - a credit is due upstream (the credit register of ``in_bwd_o`` is set or a credit is owed),
    or a route event waits to be reported;
  - a node register access is pending (``node_req_i.req``, or the response register holds the
    one-cycle ``ack``);
  - an error injection is armed on any output port (``inj_i[p].arm``);
  - with the link layer, a changed link word arrives: the wake-up output ``wake_o`` of a
    port's receiver (the forward control field ``lnk`` on ``in_fwd_i[p]`` differs from the
    one of the previous clocked cycle) or of its sender (the backward word on ``out_bwd_i[p]``
    differs from the last good one), or a link injection is armed on the port
    (``link_inj_i[p].fwd_arm`` or ``bwd_arm``); these are arrival terms, like a valid or a
    credit bit without the link layer;
  - with the link layer, a port's receiver or sender is busy (link document, "Module ports":
    dropping, a credit due, replay-buffer entries held, a flit offered, or its wake-up
    output); these terms join the input unit's busy flag of the port.

* ``hold`` keeps the clock on for ``GateHoldCycles = 4`` cycles after the last cycle with
  ``active`` (a counter loaded in every active cycle). Four cycles is the longest credit loop
  of a router port, the one toward an NI ejection buffer (flit, link and flow control document):
  the credits of the last flits sent come back while the clock still runs, and a stream that
  pauses for less than one credit round trip does not switch the gate. Correctness does not
  depend on ``hold``: with ``active`` false, no router register would change at the next edge.

Wake-up costs no cycle: ``active`` is combinational from the arriving link wires (flop outputs
of the neighbours; with the link layer the compares of ``wake_o``, link wires against local
registers, 12 and 20 bits wide on both shipped configurations) and from router registers into
the gate's latch, which is transparent while
``clk_i`` is low, so a flit that arrives in cycle ``c`` opens the edge at the end of ``c`` and
is captured at the very edge at which it would be captured without gating. Zero-load latency
is therefore 2 cycles per router with gating on or off.

``gated_o`` is 1 in a cycle whose closing edge the gate suppresses: ``!(en || scan_mode_i ||
scan_en_i)``, computed from the same enable in the ungated domain, for the counter node's
``GATED_CYCLES``. With ``clkgate_en_i = 0`` or in scan the gate is always on and ``gated_o`` is
0.

Node registers
--------------

On ``node_req_i`` (a one-cycle ``req`` pulse) the router answers one cycle later with a
one-cycle ``ack``:

* ``RouteTblBase + 4 * (2 * dst + phase)`` (``ori_pkg::RouteTblBase`` = 0x400), up-down
  configurations only. Write: ``wdata[3:0] = {valid, port}``, parity computed and stored;
  ``wdata[8]`` set stores the inverted parity (error injection). Read: ``rdata[3:0] = {valid,
  port}``, ``rdata[4]`` the stored parity bit, ``rdata[5]`` set when the entry fails its parity
  check.
* Any other address, a table address on a dimension-order router, or ``dst`` beyond the router
  count: ``ack`` with ``err`` set, no effect.

A table write takes effect for head flits routed from the next cycle on; the driver writes
tables only while the fabric is idle.

Reset
-----

All control state (VC state machines, pointers, credit counters, valid bits, route table) is
reset by ``rst_ni``; buffer and pipeline data registers have enables and no reset, and nothing
relies on their contents before they are written.

Assertions
----------

One-hot0 link valid on each input; no buffer overflow; credit counters within ``[0, depth]``;
switch and VC grants one-hot0 per output; a stage-1 register valid only with a granted
credit; no flit forwarded on an output VC that its input VC does not hold. On the ungated
clock: no performance event and no link output (valid, credit) is set in a gated cycle;
``flit`` and ``stall`` imply ``busy``; ``gated_o`` is 0 while ``clkgate_en_i`` is 0 or in scan.

Microarchitecture
-----------------

This section describes the RTL in ``rtl/router`` (file list ``rtl/router/router.f``). It adds
no behaviour to the specification above.

Block diagram
~~~~~~~~~~~~~

.. code-block:: text

                      ori_router
   in_fwd_i[p] --+-> ori_router_input [p]  (one per present port) ------------------------+
                 |    ori_link_rx: header SECDED check, arrival FSM, disc_o, hdr event    |
                 |    ori_router_route x2: route(raw dst), route(corrected dst)           |
                 |    ori_router_vc_buf x NumVc: flits + stored route, bypass             |
                 |    departure FSM per VC, requests, route-error removal, credit return  |
                 |    stage-1 register  -->  ori_router_pl_check (stage 2)  --> st2_flit  |
   in_bwd_o[p] <-+    (credit register)                                                   |
                                                                                          |
            va_req, sa_req, nonspec, port, front_ok, tail (per input port and VC)         |
                 v                         v                                              |
         ori_router_vc_alloc       ori_router_sw_alloc                                    |
         rr arbiter per output VC  rr arbiter per input port (over VCs), then per         |
         busy flags (free_o)       output port (over inputs, non-speculative first)       |
                 |                         | out_sel[o][i], consume[o][v], release[o][v]  |
                 v                         v                                              |
         ori_router_output [o] (one per present port): credit counters, crossbar  <------+
         select register, crossbar, output link register  --> out_fwd_o[o]
   out_bwd_i[o] --> credit counters --> credit_avail[o][v] --> requests of all inputs

   node_req_i --> ori_router_route_tbl (table[dst][phase] + parity, one-cycle ack) --> node_rsp_o
                  table contents --> route computation of every input port

Modules
~~~~~~~

``ori_router`` (top). Generates an input and an output unit per present port
(``ori_pkg::port_en``); absent ports drive ``'0`` and their inputs are collected into a
``unused_*`` sink. Besides the wiring between units (signals are arrays indexed ``[input
port][VC]`` or ``[output port][VC]``) it holds the clock gate, its enable and hold counter,
and the OR of the performance events:

* ``u_clkgate`` (``ori_tech_clkgate``): ``clk_i`` in, ``clk_gated`` out, which clocks every
  unit and ``hold_q``; ``test_en_i = scan_mode_i || scan_en_i``; ``en_i = gate_en =
  !clkgate_en_i || active || hold_q != 0``; ``gated_o = !(gate_en || test_en)``.
* ``active``: per present port, a link valid bit or a credit bit arriving
  (``port_arrive``), or ``port_busy``: the input unit's ``busy_o``, the output unit's
  ``fwd_o``, the output link register's valid bits, an output VC held (``!(&vc_free[p])``),
  ``inj_i[p].arm``; and ``node_req_i.req || node_rsp_o.ack``.
* ``hold_q`` (4 bits, reset 0, on ``clk_gated``): loaded with ``GateHoldCycles`` (parameter,
  default 4, at most 15) in every active cycle, else decremented while nonzero.
* ``perf_o[p]``: ``flit = fwd_o`` of output unit ``p`` (``|vc_q``), ``stall`` = OR over the
  input units of ``stall_o[p]``, ``busy = flit || held || stall``; all masked by ``PortEn``.

Assertions on the ungated clock: ``GatedNoPerf``, ``GatedNoLinkOut`` (no link valid or
credit bit in a gated cycle), ``GatedNoNodeRsp``, ``NoGatingWhenOff``, ``HoldInRange``,
``FlitIsBusy``, ``StallIsBusy``, ``NoPerfOnAbsent``.

Why ``active`` false means that no register changes at the next edge: buffers, pointers and
levels change only on an arrival or a pop, and a pop needs a front flit (stored, or on the
link); departure state, locks, output VC flags and arbiter pointers change only on grants,
which need a front flit; credit counters on a grant or an arriving credit; the stage-1 and
select registers, the link registers and the credit-return register are cleared by the next
edge only when they are nonzero, which ``active`` covers (a nonzero owed count in
``ori_credit_return`` always comes with its credit register set, since the register sends
while anything is owed); the arrival state machines and header registers change only on an
arrival; the held route event only while it is pending; the route table and its response
register only on ``node_req_i`` and the cycle after it.

``ori_router_input`` (one input port).

* ``ori_link_rx`` (shared with the NI ejection port) gives per cycle ``acc_valid[v]``,
  ``acc_flit`` (header corrected or rebuilt), ``acc_clean``, ``disc[v]`` and the arrival-side
  header event.
* Two ``ori_router_route`` instances: one on ``in_fwd_i.flit.hdr.dst`` as received (used by a
  flit that bypasses an empty buffer, so route computation runs beside the header check), one on
  ``acc_flit.hdr.dst`` (stored with the flit). Both agree whenever the header was clean.
* ``ori_router_vc_buf`` per VC: ``Cfg.vc_depth`` entries of ``{flit, port (one-hot), rt_err}``,
  one-hot read and write pointers (the read is an ``ori_onehot_mux`` on the read pointer), an
  occupancy count. Every accepted flit is written at the
  write pointer (write enable = ``acc_valid[v]``, independent of allocation); the pointer
  advances unless the flit bypassed an empty buffer and left in the same cycle. Front signals:
  ``front_valid`` = not empty or the raw link valid of the VC; ``front_ok`` = not empty or the
  flit was accepted with a clean header; front flit and route from the oldest entry, or from
  the link when empty.
* Departure FSM per VC (``dep_state_q``: ``DepIdle``, ``DepActive``, ``DepDiscard``) and the
  locked output port ``lock_port_q`` (one-hot), see "State machines".
* Requests per VC: ``va_req`` = front valid, Idle, no route error. ``sa_req`` = Active with a
  credit on the locked port's VC, or a valid Idle head with a credit and a free output VC on its
  route. ``sa_nonspec`` = Active. ``port`` = locked port (Active) or front route (Idle).
  Requesting only when the output VC is free keeps speculative switch grants from being wasted
  on output VCs that another packet holds.
* Route-error removal: among VCs in Idle whose confirmed front head has a route error, the
  lowest is removed (credit, ``ErrRoute`` event) and the VC goes to Discard unless the head is
  also the tail. One per cycle per port. The lowest candidate is ``ori_pkg::lowest_onehot``.
* Credit return: ``ori_credit_return`` (common cells), shared with the NI ejection port. Its
  register (``in_bwd_o``) is set when the VC's front flit leaves (switch grant, Discard,
  route-error removal: ``leave_i``), when ``ori_link_rx`` discards an arrival (``disc_i``), or
  while its owed count is nonzero. Departure and arrival discard in one cycle send one credit
  and increment the owed count; a cycle with neither sends an owed credit and decrements it.
* Header-side events: ``hdr_err_o`` is the arrival event when there is one, else the held
  route event ``rt_evt_q``. A route event is always registered and reported in the first cycle
  without an arrival event on that port (at least one cycle after the removal); a new removal
  waits while the held event cannot be reported in the current cycle, so no event is lost.
* Stage-1 register: ``st1_flit_q`` loads the front flit of the input-stage choice ``sa_sel``
  (selected by an ``ori_onehot_mux``) whenever there is one (data enable ahead of the used
  grant); ``st1_valid_q`` and the one-hot ``st1_vc_q`` take the used grant ``sa_gnt``.
* Hooks: ``stall_o[o]`` = OR over VCs of (front valid, ``DepActive``, ``lock_port_q`` =
  ``o``, no ``credit_avail``) or (front valid head in ``DepIdle`` without route error, routed
  to ``o``, output VC free, no ``credit_avail``): the ``sa_req`` terms without the credit,
  computed beside them. ``busy_o`` = a VC buffer not empty (``stored_o``), a VC out of
  ``DepIdle``, a credit in the return register, ``st1_valid_q`` or a held route event.
* ``ori_router_pl_check`` (stage 2) on the stage-1 register: ``ori_secded_dec`` on the payload
  codeword; the corrected codeword is forwarded (unchanged on a double error); on a double
  error with poison clear, poison is set and the header re-encoded by ``ori_secded_enc``; the
  payload event ``pl_err_o`` is raised while ``st1_valid_q`` is set. The event is built by
  ``ori_pkg::pl_event``, the function the NI ejection port uses too.

``ori_router_route``. Dimension order: an array ``dor_route[dst] = {err, one-hot port}`` for every
destination value (values beyond the router count are errors), each entry the compares of the
destination's coordinates (constants, ``ori_pkg::coord_x/coord_y``) with the router's (the straps
``my_x_i``, ``my_y_i``), and ``{err_o, port_o} = dor_route[dst_i]``. The compares depend on straps
only, which are tied to constants at the top, so they never switch (a partition's timing
constraints can declare paths from the strap inputs false); the path from ``dst_i`` is a ``2^NodeW``-to-1 multiplexer of
``NumPorts + 1`` bits. Before the straps, the same path was a decoder of ``NodeW`` bits into
constants; the multiplexer is the cost of the straps on the single-cycle stage 1 (about two more
gate levels for the 16 destinations of the edge fabric, read from the structure; no timing run of
the change was made). The compares against straps (per destination value four 5-bit magnitude
compares of a strap against a constant, in each of the two route instances of an input port) replace
constants and cost area, not path depth. Up-down: the strap ``phase_i`` first picks the row
``tbl_entry_i[dst][phase_i]`` of every destination (off the ``dst_i`` path), then ``dst_i`` selects
one, parity check ``^{par, entry}``, port decode; error for an out-of-range destination, parity
error, ``valid == 0``, a port code beyond the last port, an absent output port or the input port
itself.

``ori_router_route_tbl``. Up-down configurations: per entry a written flag ``written_q`` (control
state, reset to zero) and the written value ``stored_q``, ``stored_par_q`` (reset to zero); an
entry reads its strap ``strap_tbl_i[dst][phase]`` with its parity until its first write, then
the stored value. A reset value taken from an input would need flops with an asynchronous
load, which the platform does not have; the flag and the multiplexer sit on the table side,
off the route computation's path from the destination. Address decode from
``offset = addr - RouteTblBase``: hit when ``addr >= RouteTblBase``, ``offset < 8 *
NumRouters`` and ``offset[1:0] == 0``; ``phase = offset[2]``, ``dst = offset[3 +: NodeW]``.
The response register ``rsp_q`` holds ``{ack, err, rdata}`` for exactly one cycle after
``req`` and is zero otherwise. Assertion ``WrEnOnehot``: the per-entry write enables are
one-hot0. Dimension-order configurations have no table: every access is
acknowledged with ``err``; the table outputs are zero.

``ori_router_vc_alloc``. Per present output port ``o`` and VC ``v`` an ``ori_rr_arb`` (one
level) over the input ports with ``va_req[i][v] && port[i][v][o] && !busy_q[o][v]``. A grant is
used when ``front_ok`` of the granted input VC is set; the used grant advances the pointer and
sets ``busy_q``; ``release[o][v]`` (tail switch grant) clears it: ``busy_d = (busy_q | used) &
~release``. ``free_o = ~busy_q``. Simulation only: ``holder_q[o][v]`` (one-hot input port)
backs the assertion that every forwarded flit's input VC holds its output VC.

``ori_router_sw_alloc``. Input stage: per present input port an ``ori_rr_arb`` over its VCs'
``sa_req`` (one level in this release); an ``ori_onehot_mux`` on its grant selects the chosen
VC's port, non-speculative bit, VC grant and ``ok``. Output stage: per present output port an
``ori_rr_arb`` with two levels over the input ports whose chosen VC targets it, level 1 for
non-speculative requests. ``used[i] = won[i] && ok(chosen) && (nonspec(chosen) ||
va_gnt(chosen))``. Only used grants reach ``gnt_o`` (input VC leaves), ``out_sel_o``,
``consume_o`` (credit), ``release_o`` and the pointer updates of both stages.

``ori_router_output``. One ``ori_credit_counter`` per VC (depth ``Cfg.ni_depth`` on Local,
``Cfg.vc_depth`` elsewhere; ``avail_o`` includes the credit arriving on ``out_bwd_i``). The
crossbar select ``sel_q`` (one-hot over input ports) and ``vc_q`` (one-hot VC) register the
used grant at the end of stage 1. Stage 2: AND-OR crossbar (``ori_onehot_mux`` on ``sel_q``) of
the checked stage-1 flits into the output link register ``ori_link_tx`` (valid from ``vc_q``,
reset; flit enabled by a set valid bit, which is set exactly when ``sel_q`` is nonzero).
Error injection (reliability document, "Error injection"): ``inj_fire_o`` = ``inj_i.arm`` and
the bit of ``vc_q`` named by ``inj_i.vc``; while it is set, the header codeword ``{hdr_chk,
hdr}`` and the payload codeword ``{pl_chk, payload}`` of the crossbar output are XORed with the
low ``hdr_chk_w + hdr_w`` and ``pl_chk_w + flit_data_w`` bits of the masks before the link
register, after the payload correction of stage 2. ``inj_fire_o`` is combinational from
registers (``vc_q`` and the log node's ``inj_t``), so the log node clears ``arm`` at the end of
the same cycle. ``valid`` and the credit counters are not touched. Absent ports drive
``inj_fire_o`` zero and ignore ``inj_i``.

With ``Cfg.link_retry = 1`` the credit counters and the link register are those of
``ori_link_sender`` (``Lookahead`` 2, link document): the crossbar output and ``vc_q`` are its
new flit; the flit entering the link register is the new flit or, while a replay or a backlog
is pending, the replay buffer's entry, and ``inj_fire_o`` is decoded from that flit's VC
(``enter_valid_o``), so the flit injection also hits replayed flits. ``fwd_o`` (the ``flit``
performance event) still counts first sendings only; replays are ``link_perf_o.replay``.

``ori_router_input`` with ``Cfg.link_retry = 1``: ``ori_link_receiver`` takes the link word,
``hdr_bad_o`` of ``ori_link_rx`` and the credits due (``pop``, ``disc``), and returns
``acc_o`` to ``ori_link_rx`` (``lnk_acc_i``), which gates its valid before the arrival state
machine; ``ori_credit_return`` is not instantiated.

Stage-1 critical path
~~~~~~~~~~~~~~~~~~~~~

Two sources start the cycle: the input link (flop outputs of the upstream router) and the
router's own registers (buffer entries with stored routes, pointers, ``lock_port_q``,
``busy_q``, credit counts and arbiter masks); the downstream credit wires ``out_bwd_i`` are flop
outputs as well.

#. Bypass route: ``dst`` as received -> constant route decoder (dimension order) or
   ``NumRouters``-to-1 table mux and parity (up-down) -> one-hot port. A buffered head's route
   comes from its entry (read mux only).
#. Request: AND-OR of the one-hot port with ``credit_avail`` (``count != 0 || out_bwd_i``) and
   ``free``; no adder.
#. VC allocation (round robin over input ports) and input-stage switch allocation (round robin
   over VCs) in parallel.
#. Mux of the chosen VC's port and non-speculative bit; output-stage round robin over input
   ports with two priority levels.
#. ``used`` = won AND ``front_ok`` AND (non-speculative OR VC grant). ``front_ok`` of a
   bypassing flit is the only place where the header check (``ori_link_rx``: SECDED syndrome
   and the arrival FSM) joins the path, at the last AND. With the link layer the receiver's
   acceptance (control-word check bits, sequence compare, payload syndrome and column match)
   joins ``front_ok`` at the same place; it runs in parallel with steps 1 to 4. Its
   ``credit_avail`` is ``count != 0`` AND replay-buffer room, both register decodes, with no
   path from the backward link wires.
#. ``used`` fans out to register inputs only: stage-1 valid and VC, crossbar select, credit
   counters, buffer pointers and level, departure state, VC busy flags, arbiter masks and the
   credit-return register. The stage-1 data register is loaded with the input-stage choice,
   which is known one arbiter earlier.

A flit whose header is corrected or rebuilt, or that the arrival FSM discards, never has
``front_ok`` set in its arrival cycle: its grants are not used (pointers hold, no credit is
consumed, the VC is not taken), the output port stays idle for that cycle, and a corrected flit
competes from its buffer entry in the next cycle.

The performance events and the clock-gate enable are off this path: ``stall_o`` is an
AND-OR beside the request terms (step 2) whose only load is the counter node's entry
register; ``flit`` and ``busy`` are register decodes. The enable's arriving terms are an OR of
the link valid and credit bits (flop outputs of the neighbours), a few gate levels into the
gate's latch, which must settle before the rising edge like a flop's input.

Stage 2 is the payload decoder (XOR tree, column match, correction), the header re-encoder on
the poison path, a ``NumPorts``-to-1 AND-OR crossbar and one XOR level for error injection
(its enable comes from registers) into the output link register.

State machines
~~~~~~~~~~~~~~

Arrival side: in ``ori_link_rx`` (``ExpectHead``, ``InPacket``, ``Drain``), as specified in
"Errors"; its microarchitecture is in the network and NI document.

Departure side, per input VC (``front_ok`` below means the front flit is confirmed):

========== ============================================================== ============
state      condition                                                      next
========== ============================================================== ============
DepIdle    confirmed head with route error selected for removal, tail     DepIdle
DepIdle    confirmed head with route error selected for removal, no tail  DepDiscard
DepIdle    VC grant used, switch grant used for a tail                    DepIdle
DepIdle    VC grant used otherwise (locks ``lock_port_q``)                DepActive
DepActive  switch grant used for a tail                                   DepIdle
DepDiscard confirmed front flit removed, tail                             DepIdle
========== ============================================================== ============

In ``DepDiscard`` every confirmed front flit is removed in its cycle (credit returned, no
event). Any other case keeps the state. A front flit in ``DepIdle`` is taken as a head flit;
the arrival FSM guarantees that, except for the unhandled case of a good head inside a packet
(specification, "Errors").

Output VC (in ``ori_router_vc_alloc``): free -> busy on a used VC grant unless the same cycle
sends the packet's tail; busy -> free on the tail's used switch grant. Free is seen by requests
from the next cycle.

Timing of a route-table write: the table register updates at the end of the ``req`` cycle. A
head flit is routed as it arrives and stores its route in the buffer, so a head already
buffered before the write keeps the old route; the driver writes tables only while the fabric
is idle.

Clock gate in simulation and implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The behavioural model of ``ori_tech_clkgate`` (common cells document) is used unchanged: a
latch transparent while ``clk_i`` is low and ``clk_o = clk_i && latch``. Under Verilator 5.052
(``--binary --timing``, the options of ``dv/run_test.sh``) flops on the gated clock sample the
values that flops on the ungated clock, on another gated clock and bench drivers (non-blocking
writes after ``@(posedge clk)``) held before the same edge: this was checked by a stand-alone
experiment of two gated domains exchanging values with an ungated one and with enables taken
from flops of the other domain (no mismatch in 200 cycles against a model on the ungated
clock with explicit enables), which is not part of the repository; the network bench with
``+NET_CLKGATE`` runs the real routers that way (network document).

In implementation the gate is the platform's ICG cell, the gated clock is a branch of the NoC
clock tree below it, and ``perf_o``, ``gated_o``, ``node_rsp_o`` and the link outputs are
sampled by flops on the ungated clock or on other routers' gated clocks: the clock-tree
synthesis has to balance the gated branches with the ungated one (hold checks across the
gate as for any clock-tree level).
