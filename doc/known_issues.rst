Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason each. Each
weakness found by a test, a review or by reasoning stands here until it is fixed.

Failing tests
-------------

None. ``dv/tests/known_failing.txt`` lists any test that may fail ``make test`` without failing
it; it is empty and must always match this section.

Missed targets
--------------

None of the figures that ``make test`` measures misses its target (README, "Measured
results"). Not measured yet: timing at 500 MHz on ASAP7 (no ``make synth``) and the layout of
the sensor-hub fabric (no ``make pnr``); both are release gates of the requirements.

Features not yet built
----------------------

- Bring-up and power hooks: per-port performance counters (busy cycles, flits, credit
  stalls), the per-interface quiesce request and acknowledge, per-router clock gating
  (``CTRL.clkgate_en`` is stored but drives nothing), scan enable on clock gates
  (``scan_mode_i`` reaches every reset synchronizer). ``CTRL.err_report_en`` drives nothing
  either.
- The C driver has no interrupt service routine and no error-log or error-injection
  functions yet; tests reach those registers through the status chain directly.
- ``make coverage`` (90 % lines and branches), ``make mutants``, ``make synth`` and
  ``make pnr``. Coverage is collected by the top-level environment's covergroups only.
- Synthesis mapping of ``ori_tech_ram_2p`` to the platform's register-file macro: the flow
  settings list the macro, but the wrapper is still a behavioural array, which the flow
  refuses above 4,096 bits (the SI pending-write store of the edge fabric).
- Second-release features: link-level retry, torus, online route-table reconfiguration, AXI
  QoS regulators, AXI5 poison and data-check parity.

Design weaknesses
-----------------

- Errors on the link's valid and credit wires and in control state are not covered (left to
  link-level retry in the next release).
- A good head flit arriving while a VC is receiving a packet can only come from an error of
  three or more bits; it is not handled, and the truncated packet's output VC stays held.
  SECDED, like any SECDED code, may miscorrect errors of three or more bits.
- Loss of a response (a B or R packet discarded in the network for an uncorrectable header,
  or a poisoned response head discarded at the MI) while two or more transactions of the same
  tag are outstanding: responses are matched to the oldest transaction of their tag, so the
  next response completes the transaction whose response was lost, and every later one shifts
  by one until the newest times out. Responses carry no per-transaction sequence number yet
  (the write sequence number protects the AW-W pairing only). Found by a design review, not by
  a test.
- A split R burst that loses one of its packets gets RLAST from the next packet's ``last``
  bit, not from the beat count against AxLEN (an early RLAST, against AXI4), and losing the
  final packet merges the next read's beats into the burst.
- Late responses are matched by tag alone (the responding node is not checked), and all drop
  marks of a tag retire together; after a retirement a late response can complete whatever
  transaction holds the tag then.
- An MI timeout frees the slot of a write whose AW may still be stored at the SI, so the SI's
  pending-write store, sized to the MI limit, can overflow after a timeout (asserted, not
  refused); a subordinate slower than ``TIMEOUT_LIMIT`` can do the same.
- A write's timer runs from its AW issue, so a write whose W data were slow can time out just
  after its W tail leaves and have its real B dropped.
- With ``TIMEOUT_LIMIT = 0`` (timeout off) drop marks never retire and a W held at the SI for
  a lost AW is never drained: that SI's VC1 then blocks.
- One subordinate that stops answering holds the VC2 (complete AR at the front) or VC1 (W
  head) front of its SI, and the backpressure reaches shared links toward other destinations.
- After a timeout the freed tag keeps a drop mark; the next transaction of that ID usually
  takes the same tag, and if its response comes before the late one it is dropped in its
  place and that transaction times out in turn. Every case ends in a reported SLVERR, but
  back-to-back same-ID traffic toward a failing destination can chain timeouts.
- A write whose AW carried a discard mark and whose own W packet was also lost costs one more
  transaction (the next W of that source is drained and its AW answered SLVERR). More than
  seven consecutive lost packets of one source and destination exceed the 4-bit write
  sequence number's range.
- The SI drains a W packet whose AW has not arrived within the timeout limit;
  ``TIMEOUT_LIMIT`` must therefore exceed the worst delay of an AW on VC2 (integration
  guide). A subordinate that never answers keeps its SI write slot or read count taken.
- A write whose WLAST is missing at beat ``len + 1`` can receive its B while the MI is still
  dropping the extra beats, before the last W handshake, if the manager is slow: against the
  AXI4 rule that B follows the last W beat.
- B and R share VC0 and one ejection buffer at the MI: a manager that waits for BVALID before
  raising RREADY (or the reverse) can deadlock its own interface, and a manager that holds
  RREADY or BREADY low holds VC0 traffic toward it in the network. Managers must accept B and
  R without depending on other channels (integration guide).
- A speculative switch grant can waste an output cycle when two heads ask for the same free
  output VC and the two arbiters pick different winners (performance only); a flit whose
  header is corrected or discarded can win arbitration in its arrival cycle and give it up.
- A route-table write does not re-route head flits already buffered; the driver writes tables
  only while the fabric is idle.
- At the MI, a request that must wait (same ID toward another destination, or the outstanding
  limit) holds its direction's issue stage; later requests of that direction wait behind it.
  Read data of different IDs may interleave at packet boundaries (AXI4 allows it).
- The status-chain tag is one bit: a late response survives if a second access also times
  out before it returns. A stop has no time-out of its own. CHAIN_STATUS.err does not tell a
  node error from a time-out.
- After an ERR_CLEAR, IRQ_STATUS can stay set for up to N cycles (the summary chain's length).
- An endpoint reset without quiesce loses what is in that endpoint's clock-crossing FIFOs; a
  NoC reset during an APB transfer repeats that transfer after the reset.
- The two-port RAM model returns the old word on a read and write of one address in the same
  cycle; the platform macro's behaviour in that case is not checked.
- A depth-1 ``ori_fifo`` runs at half throughput (no unit uses depth 1). ``flit_data_w`` is
  limited to 120 bits by the error-event syndrome field. A packet addressed to its own router
  is a route error.
- With two-flit AW requests a 16-beat write costs 19 flits on the edge injection link, about
  1.05 beats per endpoint cycle at 400 MHz: the streaming target holds with a small margin.

Verification gaps
-----------------

- Testbench files are not part of ``make lint`` (Verible formats them; Verilator ``-Wall`` on
  them reports testbench-style warnings).
- Metastability is not modelled; the clock-crossing latency of four read-clock cycles when a
  synchronizer resolves late is by reasoning only. The formal proofs use ideal synchronizers.
- Not tested: errors of three or more bits; errors on two router ports in the same cycle;
  route tables other than the reset defaults under random traffic; an endpoint reset with its
  own transactions in flight (needs quiesce); a poisoned R head at the MI through the
  network; SI-Lite exclusive writes against an erroring subordinate.
- The cells' own concurrent assertions are not part of the formal proofs (Yosys reads them
  with ``SYNTHESIS`` defined); the harnesses restate the properties.
- CI time: ``.ci/run`` took 20 minutes on 8 cores (about 90 CPU-minutes); the edge-fabric
  top-level and network builds take several minutes each, so two cores need well over the
  ten-minute aim (within the two-hour limit by that count).
