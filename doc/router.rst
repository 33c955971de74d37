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
     parameter int unsigned   RouterId  = 0,
     parameter type           hdr_t      = logic,
     parameter type           flit_t     = logic,
     parameter type           link_fwd_t = logic,
     parameter type           link_bwd_t = logic
   ) (
     input  logic                                     clk_i,
     input  logic                                     rst_ni,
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
     output ori_pkg::err_evt_t  [NumPorts-1:0]        pl_err_o
   );

Ports are ``ori_pkg::port_e``: Local 0, North 1 (+y), East 2 (+x), South 3, West 4. A port is
present when ``ori_pkg::port_en(Cfg, RouterId)`` has its bit set; the logic of an absent port is
not generated, its outputs are zero and its inputs are ignored. The credit counters of the local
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

* Mesh (``RouteXy``, ``RouteYx``): dimension order from the router's coordinates (a constant
  table built at elaboration from ``ori_pkg::coord_x/coord_y``) and the destination's. XY
  corrects x first (East or West) then y (North for +y, South for -y); YX the other way round;
  equal coordinates route to Local.
* Ring and hybrid (``RouteUpdown``): a table ``table[dst][phase]`` per router of
  ``ori_pkg::route_entry_t`` ``{valid, port}`` with one even-parity bit per entry. The phase of a
  head flit is the label of its input port, ``ori_route_tbl_pkg::in_phase(Cfg.route_tbl,
  RouterId, port)``; the local port is ``PhaseUp``. The table resets to
  ``ori_route_tbl_pkg::default_entry(...)`` and is written and read through the node register
  port.
* Route error: a table entry with a parity error or ``valid == 0``, a destination beyond the
  router count, a mesh destination equal to this router where no Local port exists, or an
  output port that is absent or equal to the input port. The head flit is then removed without
  being forwarded (ErrRoute event) and the VC enters ``Discard`` unless the head is also the
  tail.

Allocation
----------

* VC allocation, separable; the output VC is fixed by the message class: input VC ``v`` asks for
  output VC ``v`` of its output port. Per output VC a round-robin arbiter (``ori_rr_arb``) over
  the input ports whose VC ``v`` asks for it; it grants only a free output VC. A granted output VC
  is held by that input VC until its tail is granted in switch allocation. A single-flit packet
  allocates and frees it in the same cycle.
* Switch allocation, separable and input-first. Per input port, a round-robin among its VCs that
  hold a flit at the front, a route (locked, or computed this cycle for a head), and a credit for
  their output VC; highest VC priority level first, round-robin among equal levels (all equal in
  this release). Then per output port a round-robin among the input ports whose chosen VC
  targets it; requests of VCs that already hold their output VC (non-speculative) win over head
  flits whose VC allocation is in the same cycle (speculative). A speculative grant is used only
  if the VC allocation for it succeeds in the same cycle; otherwise the head retries
  non-speculatively if VC allocation succeeded, or both retry.
* Arbiter pointers advance only on a grant that is used.

Credits and flow control
------------------------

* Per output port and VC an ``ori_credit_counter``; a switch grant consumes a credit; a credit on
  ``out_bwd_i`` is usable in the cycle it arrives.
* Per input VC the router returns one credit on ``in_bwd_o`` for every flit that leaves the
  buffer (switch grant, including bypass) and for every flit it discards (at arrival or in
  ``Discard``). ``in_bwd_o`` is a register output. When two credits of one VC are due in the
  same cycle, the second is kept in a small per-VC count and sent in a later cycle; credits are
  never lost.
* A VC buffer never overflows: an arriving flit always finds space, because the sender held a
  credit; an assertion checks it.

Errors (team specification)
---------------------------

Every input port checks header and payload of every flit.

* Header, as the flit arrives (stage 1), with the one-hot ``valid`` naming the VC:

  - syndrome zero and ``hdr.vc`` equal to the valid VC: good;
  - single-bit error: corrected, event ``ErrHdrCorr``; the flit is stored with the corrected
    header codeword and is not allocated in this cycle;
  - uncorrectable (``double``), or a good header whose ``vc`` disagrees with the valid VC: event
    ``ErrHdrUncorr`` (``ErrVcMismatch`` for the latter); treated as a bad header below.

* Arrival state machine, per VC:

  - ``ExpectHead`` and a good head flit: accepted; to ``InPacket`` unless it is also the tail.
  - ``ExpectHead`` and a bad header: discarded, credit returned; to ``Drain``.
  - ``ExpectHead`` and a good flit without head set: discarded, event ``ErrHdrUncorr`` with
    syndrome zero; to ``Drain`` unless it has tail set.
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
credit; no flit forwarded on an output VC that its input VC does not hold.
