Network generation and NI flit port
===================================

ori_network
-----------

``ori_network`` (``rtl/network``) instantiates one ``ori_router`` per router of the
configuration, with its port set ``ori_pkg::port_en(Cfg, r)`` and its position straps
``ori_strap_pkg::router_strap(Cfg, r)`` (router specification, "Parameters and ports"), and
joins every port that has a neighbour (``ori_pkg::neighbor`` and
``ori_pkg::neighbor_port``) to the facing port of that neighbour: the output link of one is the
input link of the other, in both directions. Topologies: X by Y mesh, ring of N (East toward
router i+1, West toward i-1), and the ring-with-mesh hybrid of *TPNoC: An Efficient Topology
Reconfigurable NoC Generator*, section 5 (ring routers ``0 .. ring_size-1``, mesh routers after
them, id = ring_size + y * mesh_x + x; the bridge joins ring router 0's South port to the first
mesh router's West port), and the X by Y torus (architecture, "Torus with dateline VCs"). A
port without a neighbour or endpoint is absent in the router.

Torus wiring (``TopoTorus``): router ``r = y * mesh_x + x`` as on the mesh; ``ori_pkg::neighbor``
adds the wraparound links, so East of ``(mesh_x-1, y)`` is ``(0, y)``, West of ``(0, y)`` is
``(mesh_x-1, y)``, North of ``(x, mesh_y-1)`` is ``(x, 0)`` and South of ``(x, 0)`` is
``(x, mesh_y-1)``; ``ori_pkg::neighbor_port`` faces East with West and North with South, as on
the mesh. Every router therefore has all four network ports, and the generator below wires
the wraparound links with the same rule as every other link (no case of its own); the
elaboration check that each facing port leads back covers them. ``ori_cfg_pkg`` ships the
torus as a third configuration:

=====================  ===================================================================
configuration          ``EdgeTorusCfg`` (``cfg_by_index(3)``, lint and elaboration index 3)
=====================  ===================================================================
topology, routing      4x4 torus, XY dimension order, minimal, ties to the positive direction
endpoints, widths      as ``EdgeCfg``: MIs at routers 0-7, SIs at 8-15 (12 and 13 AXI4-Lite),
                       64-bit payload and AXI data, 32-bit address, 8-bit ID
VCs                    two per class (six physical VCs) of ``vc_depth = 4`` flits; NI
                       ejection buffers of ``ni_depth = 6`` flits per physical VC
link layer             with retry on every link (``link_retry = 1``), as the edge fabric
=====================  ===================================================================

The credit loop with the link layer is four cycles between routers, equal to the VC depth of
4, so one VC streams one flit per cycle; toward an NI ejection port it is five, within the NI
depth of 6. The torus links of a 4x4 layout are longer than the mesh's unless the layout is
folded (architecture, "Torus with dateline VCs"); that is physical planning and not laid out
here.

``ori_network`` is the network of routers without their status nodes: the network bench
(``dv/tb/network``) and the NI agent's fabric use it. ``ori_noc`` builds its own network of
router nodes (``ori_noc_router_node``: router and status node, integration guide,
"Partitions") with the same joins from the same functions.

.. code-block:: systemverilog

   module ori_network #(
     parameter ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
     parameter type           hdr_t      = logic,
     parameter type           flit_t     = logic,
     parameter type           link_fwd_t = logic,
     parameter type           link_bwd_t = logic
   ) (
     input  logic                                        clk_i,
     input  logic                                        rst_ni,
     // Endpoint links, indexed by endpoint (ori_pkg::ep_router gives its router)
     input  link_fwd_t            [NumEp-1:0]            ep_fwd_i,   // NI to router Local input
     output link_bwd_t            [NumEp-1:0]            ep_bwd_o,
     output link_fwd_t            [NumEp-1:0]            ep_fwd_o,   // router Local output to NI
     input  link_bwd_t            [NumEp-1:0]            ep_bwd_i,
     // Node registers, per router
     input  ori_pkg::node_req_t   [NumRouters-1:0]       node_req_i,
     output ori_pkg::node_rsp_t   [NumRouters-1:0]       node_rsp_o,
     // Error events, per router and input port
     output ori_pkg::err_evt_t    [NumRouters-1:0][NumPorts-1:0] hdr_err_o,
     output ori_pkg::err_evt_t    [NumRouters-1:0][NumPorts-1:0] pl_err_o,
     // Error injection, per router and output port
     input  ori_pkg::inj_t        [NumRouters-1:0][NumPorts-1:0] inj_i,
     output logic                 [NumRouters-1:0][NumPorts-1:0] inj_fire_o,
     // Clock gating and test controls, per router
     input  logic                 [NumRouters-1:0]               clkgate_en_i,
     input  logic                 [NumRouters-1:0]               scan_mode_i,
     input  logic                 [NumRouters-1:0]               scan_en_i,
     // Performance events and gated-cycle flags, per router (and output port)
     output ori_pkg::port_perf_t  [NumRouters-1:0][NumPorts-1:0] perf_o,
     output logic                 [NumRouters-1:0]               gated_o
   );

The clock-gating controls and the event outputs are those of ``ori_router`` (router
specification, "Performance events" and "Clock gating"), passed through per router: the top
level can register ``CTRL.clkgate_en`` and the scan controls per router position like the
counter control. ``inj_i``, ``clkgate_en_i``, ``scan_mode_i`` and ``scan_en_i`` default to
zero where an instance leaves them unconnected (no injection, every clock gate on).

``NumEp = ori_pkg::num_ep(Cfg)``, ``NumRouters = ori_pkg::num_routers(Cfg)``. The network adds no
logic of its own between routers: links are wires between link registers.

ori_ni_flit_port
----------------

The single boundary between a network interface's packer and unpacker and the network
(``rtl/ni``). One channel per message class on each side.

.. code-block:: systemverilog

   module ori_ni_flit_port #(
     parameter ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
     parameter type           hdr_t      = logic,
     parameter type           flit_t     = logic,
     parameter type           link_fwd_t = logic,
     parameter type           link_bwd_t = logic,
     parameter type           ni_flit_t  = logic
   ) (
     // (clk_i, rst_ni, then) router index of this position: a strap, quasi-static
     input  logic [ori_pkg::MaxNodeW-1:0] node_i,
     input  logic                                   clk_i,
     input  logic                                   rst_ni,
     // Injection from the packer, indexed by ori_pkg::msg_class_e
     input  logic              [NumClasses-1:0]     inj_valid_i,
     output logic              [NumClasses-1:0]     inj_ready_o,
     input  ni_flit_t          [NumClasses-1:0]     inj_flit_i,   // node = destination
     // Ejection to the unpacker
     output logic              [NumClasses-1:0]     ej_valid_o,
     input  logic              [NumClasses-1:0]     ej_ready_i,
     output ni_flit_t          [NumClasses-1:0]     ej_flit_o,    // node = source
     // Link to the router's Local input and from its Local output
     output link_fwd_t                              out_fwd_o,
     input  link_bwd_t                              out_bwd_i,
     input  link_fwd_t                              in_fwd_i,
     output link_bwd_t                              in_bwd_o,
     // Error events of the ejection port
     output ori_pkg::err_evt_t                      hdr_err_o,
     output ori_pkg::err_evt_t                      pl_err_o,
     // Error injection on the injection link register (reliability specification)
     input  ori_pkg::inj_t                          inj_i,
     output logic                                   inj_fire_o,
     // Performance events, for the counter node, and the idle flag, for the NI clock gate
     output ori_pkg::ni_perf_t                      perf_o,
     output logic                                   idle_o,
     // Link layer: wake-up of the NI clock gate (a changed link word); the link events,
     // counters and injection ports follow (link document, "Events and counters")
     output logic                                   link_wake_o,
     ...
   );

Injection:

* Each class has a class queue of two entries (``inj_ready_o`` = not full); a packet's flits
  of one class keep their order. The packer must present a class's packet as consecutive flits
  (head ... tail); packets of different classes may interleave at flit granularity on the link,
  since each class is a separate VC.
* Each cycle a round-robin among classes whose queue front has a credit for its VC (VC =
  class) picks one flit; its header ``{head, tail, poison, vc, dst = node, src = node_i}`` and
  payload are SECDED-encoded and written to the link register ``out_fwd_o`` with the one-hot
  ``valid`` of its VC. ``poison`` is the packer's: set only on a beat flit that an AXI5
  interface poisons at the ingress (AXI network interface document, "AXI5 poison and data
  check"), 0 on every other flit. Credit counters start at ``Cfg.vc_depth`` (the router's input buffer).
* Zero-load latency: a flit accepted in cycle ``t`` (``inj_valid_i && inj_ready_o``) is on
  ``out_fwd_o`` in cycle ``t+2``: the class queue is a register stage (no bypass), so the
  packer's logic and the class arbitration with the SECDED encoder are in different cycles.

Ejection:

* The flit on ``in_fwd_i`` is checked as a router input checks it: header correction or the
  arrival state machine with ``Drain`` and the rebuilt poisoned tail (router specification,
  "Errors"), payload correction or poison. A good head flit whose ``dst`` is not ``node_i`` is
  discarded (``ErrRoute``) with its packet, as a route error.
* Accepted flits are written, corrected, into a per-VC buffer of ``Cfg.ni_depth`` entries;
  ``ej_valid_o[c]`` is set while buffer ``c`` is not empty, ``ej_flit_o[c]`` is its front
  ``{head, tail, poison, node = src, payload}``.
* A credit goes back on ``in_bwd_o`` (register output) for every flit the unpacker takes and
  for every flit discarded.
* Zero-load latency: a flit that arrives in cycle ``t`` is offered on ``ej_valid_o`` in cycle
  ``t+1``.

Performance events and idle flag:

* ``perf_o.inj[c]``: a flit of class ``c`` is injected into the network: it is on
  ``out_fwd_o`` with ``valid[c]`` set in this cycle (the link register's output). One per
  flit, so over a run it equals the number of flits of class ``c`` that the packer handed over
  and that left the class queue.
* ``perf_o.ej[c]``: a flit of class ``c`` is handed to the unpacker: ``ej_valid_o[c] &&
  ej_ready_i[c]``. Flits discarded at arrival (header errors, a head for another node) never
  count.
* ``idle_o``: nothing in the flit port can change at the next clock edge: both class queues
  and ejection buffers are empty, the injection link register holds no flit, no credit is due
  back to the router (credit register clear, nothing owed), and nothing arrives or is offered
  in this cycle (no valid bit on ``in_fwd_i``, no credit on ``out_bwd_i``, no ``inj_valid_i``).
  The arriving terms are combinational, so a clock gate enabled by ``!idle_o`` (with the
  network interface's own idle flag) wakes in the cycle a flit or credit arrives and captures
  it at the edge at which it would be captured without gating, as the router's gate does.
  Credit counters that are not full do not keep the port busy: their credits arrive on
  ``out_bwd_i`` and wake it. ``ej_ready_i`` alone does not clear ``idle_o``: with the buffers
  empty it changes nothing.
* ``link_wake_o`` (link layer only, zero without it): the ejection side's receiver sees a
  forward control field on ``in_fwd_i`` that differs from the previous one, or the injection
  side's sender a backward word on ``out_bwd_i`` that differs from the last good one (their
  ``wake_o``, link document, "Module ports"): a compare of the link wires with registers. It
  also clears ``idle_o`` (through the sender's and receiver's busy flags), and ``ori_noc_ni``
  ORs it, with an armed link injection, into the wake-up of the NI clock gate (``ori_ni_gate``,
  integration guide, "Clock gating"), so that a credit count, an acknowledgement, a NACK or a
  damaged control word arriving while the NI's clock is off opens the gate for the edge that
  ends its cycle.

All three outputs are combinational from registers of the flit port and from its input wires;
they add no logic to its latency paths.

Latency
-------

Head-flit latency as the reference paper measures it (section 4.2): from the cycle the packer
hands the head flit to the ingress flit port to the cycle the egress flit port hands it to the
unpacker. With 2 cycles of injection, 2 cycles per router and 1 cycle of ejection, a path
through ``n`` routers takes ``2n + 3`` cycles at zero load (17 corner to corner on the 4x4
mesh); the budget of the requirements is ``2n + 4`` (18).

Microarchitecture
-----------------

This section describes the implementation of ``ori_link_rx``, ``ori_ni_flit_port`` and
``ori_network`` (``rtl/ni``, ``rtl/network``). The behaviour is the one specified above and in the
router specification ("Errors"); where those leave a choice, the choice made is stated here.

ori_link_rx (arrival check)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Shared by every router input port and by the NI ejection port. All outputs are combinational
from the arriving link word ``in_fwd_i`` and the per-VC state registers; the state and the
arrival header registers update at the end of the arrival cycle.

* Header check: ``ori_secded_dec`` over ``{hdr_chk, hdr}``. The VC index is encoded from the
  one-hot ``valid``. A header is *good* when it is correctable (``double`` clear) and its
  corrected ``vc`` equals that index; the corrected fields decide everything that follows.
* Per-VC arrival state ``ExpectHead`` / ``InPacket`` / ``Drain`` (reset ``ExpectHead``), and per VC
  arrival header registers ``src`` and ``dst`` (datapath, loaded by an accepted head, no reset;
  read only in ``InPacket``, which an accepted head always precedes).

  .. list-table::
     :header-rows: 1

     * - state, arriving flit
       - action
       - next state
     * - ExpectHead or Drain, bad header
       - discard
       - Drain
     * - ExpectHead or Drain, good head for this node
       - accept, load the arrival registers
       - InPacket, or ExpectHead if tail
     * - ExpectHead or Drain, good head for another node (``CheckDst`` only)
       - discard (``ErrRoute``)
       - Drain, or ExpectHead if tail
     * - ExpectHead or Drain, good non-head flit
       - discard (``ErrHdrUncorr`` in ExpectHead only)
       - Drain, or ExpectHead if tail
     * - InPacket, good
       - accept
       - ExpectHead if tail, else InPacket
     * - InPacket, bad header
       - accept as rebuilt poisoned tail
       - Drain

* Rebuilt tail: ``{head 0, tail 1, poison 1, vc, dst, src}`` from the VC's arrival registers,
  encoded by one ``ori_secded_enc`` per VC directly from those registers, so the encoder is not on
  the arrival path; the arriving flit only selects the codeword (an ``ori_onehot_mux`` on the
  link valid, which also selects the VC's ``src`` and ``dst`` for the event). The payload stays
  as received.
* ``acc_flit_o`` carries the corrected header codeword (check bits included), or the rebuilt one.
  ``acc_clean_o`` is set for an accepted flit with zero header syndrome that was not rebuilt.
* ``CheckDst`` compares the corrected ``dst`` of head flits with ``node_i`` (the position's
  router index, a strap input; a router input port, which has no destination check, ties it
  to zero). A good body flit
  whose ``dst`` differs inside a packet can only come from an error of three or more bits; like a
  good head in ``InPacket`` it is not handled in this release.
* Events (``hdr_err_o``), one per cycle, in priority order: ``ErrHdrUncorr`` for an
  uncorrectable header, ``ErrVcMismatch`` for a correctable header with the wrong ``vc`` (a
  corrected header with the wrong ``vc`` reports the mismatch, not the correction), ``ErrRoute``
  for a head for another node, ``ErrHdrUncorr`` for a good non-head flit in ``ExpectHead``,
  ``ErrHdrCorr`` for a corrected single-bit error. The header check reports in every state,
  ``Drain`` included, so every soft error on a header is counted even when its flit is
  discarded. The syndrome field is the header syndrome as computed (zero for a stray non-head
  flit unless it was also corrected); SrcID and DestID are the corrected fields, or the arrival
  registers for a rebuilt tail.

ori_ni_flit_port
~~~~~~~~~~~~~~~~

A wrapper of ``ori_ni_inject`` and ``ori_ni_eject``; the two sides share nothing but the clock
and reset.

Injection (``ori_ni_inject``), two cycles: ``inj_flit_i`` -> class queue write (cycle ``t``);
class queue head -> one-hot grant select -> header build -> ``ori_secded_enc`` (header and
payload) -> link register (cycle ``t+1``), so the link word is on ``out_fwd_o`` in ``t+2``.

* Class queue per class: ``ori_fifo`` of two entries, a register stage without bypass: every
  accepted flit is written, and the front of a class is its queue head only. The packer's logic
  therefore ends at the queue write, and the arbitration and encoder path starts from flops.
  ``inj_ready_o`` is the not-full flag, a register decode, so there is no path from credits or
  arbitration back to the packer. With two entries one class still streams one flit per cycle
  (a write and a read in the same cycle keep the level).
* Arbitration: ``ori_rr_arb`` over the classes whose front is valid and whose injection VC has
  a credit; the pointer moves on every grant. One flit per cycle leaves the port. Class ``c``
  injects on physical VC ``c * vc_per_class`` (its sub-VC 0; flit document, "Message classes
  and physical VCs"); with ``vc_per_class = 2`` the sub-VC 1 credit counters are never consumed.
* Header ``{head, tail, poison 0, vc = class, dst = node, src = node_i}``; the packer's poison
  bit is not carried into the network.
* Credits: one ``ori_credit_counter`` per physical VC (``Depth = Cfg.vc_depth``), consumed by the
  grant, returned by ``out_bwd_i`` and usable in the cycle the credit arrives.
* Grant select: ``ori_onehot_mux`` on the class grant.
* Link register: ``ori_link_tx``; ``valid`` is reset control state, the flit a datapath register
  loaded on a grant.
* Error injection (reliability document, "Error injection"): ``inj_fire_o`` = ``inj_i.arm``
  and the class grant bit named by ``inj_i.vc``; while it is set the encoded header and payload
  codewords are XORed with the low bits of ``inj_i.hdr_mask`` and ``inj_i.pl_mask`` (the bits
  beyond the codeword widths are ignored) on their way into the link register. ``inj_fire_o``
  is combinational from the grant, in the cycle the flit enters the link register; ``valid``
  and the credits are unchanged.
* ``idle_o`` of the injection side: both class queues empty, link register valid clear, no
  ``inj_valid_i``, no credit on ``out_bwd_i``. Assertions ``IdleNoGrant`` and
  ``IdleStaysEmpty``.
* Assertions ``PacketStartsWithHead`` and ``NoHeadInsidePacket`` (per class, from a
  simulation-only in-packet flag): the flits of a class leave as head ... tail, with no flit of
  another packet of that class in between, which the packer must guarantee.

Ejection (``ori_ni_eject``), latency path: ``in_fwd_i`` -> ``ori_link_rx`` (header check and
arrival state, write enable) and, in parallel, ``ori_secded_dec`` on the payload -> per-VC
buffer write. The buffer output is a register, so ``ej_valid_o`` rises in the cycle after
arrival.

* ``ori_link_rx`` with ``CheckDst = 1``.
* Payload: corrected data are written; an uncorrectable payload sets poison in the buffered
  flit. Event ``ErrPlCorr`` for a single-bit error, ``ErrPlUncorr`` for an uncorrectable payload
  whose header poison is clear (a rebuilt tail is always poisoned, so it never reports
  ``ErrPlUncorr``). The event is built by ``ori_pkg::pl_event``, shared with the router's
  payload check. Payload events are reported for accepted flits only; both event outputs are
  combinational in the arrival cycle and are registered by their consumer.
* Buffers: one ``ori_fifo`` of ``Cfg.ni_depth`` entries per VC, of ``ni_flit_t`` ``{head, tail,
  poison, node = src, payload}``. An arriving flit always finds space, since the router held a
  credit for it (assertion ``NoBufOverflow``).
* Class merge (``vc_per_class = 2``): each class has two buffers, one per sub-VC, and a packet
  may arrive on either. Per class a lock register (reset: unlocked) and a one-bit round-robin
  pointer choose the buffer that ``ej_valid_o[c]``, ``ej_flit_o[c]`` and ``ej_ready_i[c]`` serve:
  while locked, the locked buffer; while unlocked, a nonempty buffer, the one the pointer names
  when both are nonempty (their fronts are heads then). A taken head without tail locks its
  buffer, a taken tail unlocks and moves the pointer to the other buffer, so the unpacker sees
  whole packets per class, one at a time, and neither sub-VC starves. ``ej_valid_o[c]`` is the
  selected buffer's not-empty flag, a decode of registers. With ``vc_per_class = 1`` buffer
  ``c`` serves class ``c`` directly, as in the first release.
* Credit return (``ori_credit_return``, shared with the router input port): per VC the credits
  due in a cycle are the flit taken by the unpacker, the flit discarded at arrival and the owed
  count. One is registered onto ``in_bwd_o``, the rest stay in
  the owed count; buffered flits, owed credits and credits in flight together never exceed the
  buffer depth, which bounds the count (assertion ``OwedBounded``).
* Events and idle (in ``ori_ni_flit_port``): ``perf_o.inj[c]`` = the OR of class ``c``'s bits
  of ``out_fwd_o.valid`` (the injection link register), ``perf_o.ej = ej_valid_o & ej_ready_i``; ``idle_o`` = the
  injection side's idle and, for the ejection side, ``ej_valid_o``, ``in_bwd_o.credit`` and
  ``in_fwd_i.valid`` all clear (a nonzero owed credit count always comes with the credit
  register set). Assertions ``IdleNoEvents`` and ``IdleStaysQuiet``.
* Credit loop of the ejection port: a router grant in cycle ``t`` arrives at the NI in ``t+2``,
  is readable in ``t+3`` and, taken at once, returns its credit in ``t+4``, usable by the router
  in that cycle. The loop is 4 cycles, one more than between routers since the ejection buffer
  has no bypass; ``Cfg.ni_depth >= 4`` (``ori_pkg::cfg_is_legal``) therefore still lets one VC
  stream one flit per cycle into an unpacker that is always ready.

ori_network
~~~~~~~~~~~

Only wiring and elaboration checks. Per router ``r`` a generate block instantiates
``ori_router`` with ``PortEn = ori_pkg::port_en(Cfg, r)`` and ``strap_i`` tied to
``ori_strap_pkg::router_strap(Cfg, r)``, and per port ``p``:

* Local port: endpoint index ``e`` = the number of routers below ``r`` with an endpoint; the
  input link is ``ep_fwd_i[e]`` and the output credits ``ep_bwd_i[e]``. An elaboration check
  confirms ``ori_pkg::ep_router(Cfg, e) == r``. The outputs ``ep_fwd_o[e]`` and ``ep_bwd_o[e]``
  take the router's Local output link and Local input credits.
* Other ports with a neighbour ``n = ori_pkg::neighbor(Cfg, r, p)``: the input link is the
  output link of port ``ori_pkg::neighbor_port(Cfg, r, p)`` of router ``n``, the output credits
  that port's input credits. An elaboration check confirms that this facing port leads back to
  ``r``, so both directions of every link pair up.
* Absent ports: inputs tied to ``'0``; their outputs (zero by the router specification) are left
  unconnected.
* Error injection: ``inj_i[r]`` and ``inj_fire_o[r]`` connect to router ``r``'s ``inj_i`` and
  ``inj_fire_o`` as they are, indexed by output port; entries of absent ports are ignored by the
  router and read zero.
* Clock gating and events: ``clkgate_en_i[r]``, ``scan_mode_i[r]``, ``scan_en_i[r]``,
  ``perf_o[r]`` and ``gated_o[r]`` connect to router ``r``'s ports of the same names. Assertion
  ``GatedOnlyEnabled``: ``gated_o[r]`` only with ``clkgate_en_i[r]`` set and both scan inputs
  clear.

Network bench (``dv/tb/network``): ``+NET_CLKGATE`` sets ``clkgate_en_i`` of every router
(default clear: every gate on) and prints, at the end, the cycles each router's clock was
gated off.

Elaboration checks: ``ori_pkg::cfg_is_legal``, at least one endpoint, and ``$bits`` of
``hdr_t``, ``flit_t``, ``link_fwd_t`` and ``link_bwd_t`` against the ``ori_pkg`` widths. The same
``$bits`` checks are in ``ori_link_rx`` and ``ori_ni_flit_port``; ``ori_ni_eject`` also checks that
the payload syndrome fits ``ori_pkg::MaxSyndW``.
