Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason each. Each
weakness found by a test, a review or by reasoning stands here until it is fixed.

Failing tests
-------------

None at the time of writing; ``dv/tests/known_failing.txt`` lists any test that is allowed to
fail ``make test`` and must match this section.

Missed targets
--------------

None of the measured targets is missed (README, "Measured results"). Not yet measured: timing
at 500 MHz (``make synth`` is not built), layout of the sensor-hub fabric (``make pnr`` is not
built).

Features not yet built
----------------------

- Reliability unit: MI timeout (the outstanding table's timer field is stored but never
  advanced, so a transaction whose response is lost to an unattributable poisoned head, or
  whose AW head was lost at the SI, never completes and holds its tag and slot); per-port
  correction counters; first-error capture registers; error and timeout interrupts
  (``irq_error_o``, ``irq_timeout_o``); error-injection registers other than the route-table
  parity bit. The routers and NIs already emit the error events these consume.
- Bring-up and power hooks: per-port performance counters, quiesce request and acknowledge,
  per-router clock gating, scan enable on clock gates (``scan_mode_i`` already reaches every
  reset synchronizer).
- ``make coverage``, ``make formal``, ``make mutants``, ``make synth`` and ``make pnr``.
- Second-release features (link-level retry, torus, online reconfiguration, QoS regulators,
  AXI5 poison and parity).

Design weaknesses
-----------------

- Errors on the link's valid and credit wires and in control state are not covered (the
  architecture leaves them to link-level retry in the next release).
- A good head flit arriving while a VC is receiving a packet can only come from an error of
  three or more bits; the router and NI do not handle it, and the output VC of the truncated
  packet stays held.
- SECDED, like any SECDED code, may miscorrect errors of three or more bits.
- A request packet whose header is uncorrectable is dropped whole by the flit port and leaves
  no discard mark in the SI's pending-write store; that AW's W packet is then matched to the
  source's next AW, and later writes of that source are misattributed. A poisoned request's
  type bit (AW or AR) is trusted as received, with the same consequence when it flips.
- A poisoned B flit is completed as SLVERR when its tag names an active write; a corrupted tag
  that names another active write completes the wrong transaction.
- A speculative switch grant can waste an output cycle when two heads ask for the same free
  output VC and the VC and switch arbiters pick different winners (performance only).
- A flit whose header will be corrected or discarded can win switch arbitration in its arrival
  cycle and give the grant up, idling that output for a cycle (error case only).
- A route-table write does not re-route head flits already buffered (their route is computed
  on arrival); the driver writes tables only while the fabric is idle.
- At the MI, a request that must wait (same ID toward another destination, or the outstanding
  limit) holds its direction's issue stage; later requests of that direction, other IDs
  included, wait behind it.
- Read data of different IDs may interleave at packet boundaries (allowed by AXI4; a manager
  that cannot accept interleaved read data is not supported).
- A request word on the status chain for a node number beyond the router count waits for the
  full chain time-out; a stop has no time-out of its own, so a node that never acknowledges
  makes every later access to that stop time out.
- CHAIN_STATUS.err does not tell a node error from a chain time-out.
- An endpoint reset without quiesce loses what is in that endpoint's clock-crossing FIFOs; a
  NoC reset during an APB transfer repeats that transfer after the reset.
- The two-port RAM model returns the old word on a read and write of one address in the same
  cycle; the behaviour of the platform macro in that case is not checked.
- A depth-1 ``ori_fifo`` runs at half throughput (its ready is registered); no unit uses depth 1.
- ``flit_data_w`` is limited to 120 bits by the error-event syndrome field.
- A packet addressed to its own router is a route error (a U-turn at the local port).

Verification gaps
-----------------

- Testbench files are not part of ``make lint``; Verilator ``-Wall`` on them reports style
  warnings (file names, unused interface signals driven through virtual interfaces).
- Metastability is not modelled in simulation; the clock-crossing latency of four read-clock
  cycles when a synchronizer resolves late is by reasoning only.
- Errors of three or more bits, errors on two router ports in the same cycle, and route tables
  other than the reset defaults under random traffic are not tested.
