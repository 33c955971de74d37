Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason each. Each
weakness found by a test, a review or by reasoning stands here until it is fixed.

Failing tests
-------------

``dv/tests/known_failing.txt`` lists the tests that may fail ``make test`` without failing
it; it must always match this section. It is empty: every test of ``make test`` is expected
to pass.

Missed targets
--------------

None of the figures that ``make test`` measures misses its target (README, "Measured
results"). Not measured:

- Timing after layout. ``make synth`` times both configurations before placement (no wire
  delay, ideal clocks): every clock meets its period at WC (clk_noc: edge +174.8 ps on the
  synthesized netlist, its floorplan not finished; hub +2.9 ps on the floorplan, -1.1 ps on
  the synthesized netlist, in the AXI4-Lite SI's AR splitter into the read tracker's timer
  counters), so no path failed that could be fixed in the RTL on this evidence. The hub's
  worst paths were improved in the RTL all the same (see "Timing" below): its synthesized
  netlist then has +327.0 ps on clk_noc at WC, measured with the flow's synthesis step and a
  timing script of the report's settings; ``make synth`` has not been rerun on that RTL, and
  the edge fabric's figure is from the RTL before those fixes. Hold at BC:
  -1.9 ps on the edge at a register-file macro's write-data pin before clock-tree synthesis
  and hold repair.
- The layout of the sensor-hub fabric (no ``make pnr``). At 676,672 cells (``make synth``) it
  needs about 26 partitions of at most 40,000 cells, and an MI (about 53,800 cells) or an SI
  (about 52,100) does not fit one partition on its own (integration guide, "Synthesis and
  timing"); the NIs' area (the SI's pending-write store and the crossings' FIFOs in flops, the
  MI's address decoder) is not reduced yet.

Features not yet built
----------------------

- ``make coverage`` (90 % lines and branches), ``make mutants`` and ``make pnr``. Coverage is
  collected by the environments' covergroups and printed as ``COVERAGE`` lines.
- The SDC has no clock-gating constraints of its own: ``ori_tech_clkgate`` maps onto the
  platform's integrated clock-gate cell under ``SYNTHESIS``, whose liberty description carries
  the gating checks; the hub's timing run (``make synth``) times the gated clocks as ideal
  clocks before placement, and its report does not list the gating checks separately.
- Second-release features: link-level retry, torus, online route-table reconfiguration, AXI
  QoS regulators, AXI5 poison and data-check parity.

Design weaknesses
-----------------

Flit, link and router:

- Errors on the link's valid and credit wires and in control state are not covered (left to
  link-level retry in the next release).
- A good head flit arriving while a VC is receiving a packet can only come from an error of
  three or more bits; it is not handled, and the truncated packet's output VC stays held.
  SECDED, like any SECDED code, may miscorrect errors of three or more bits; a response header
  so miscorrected, or a stray packet of a completed slot, can match a reused slot that kept its
  epoch (after a normal completion the epoch does not advance).
- A speculative switch grant can waste an output cycle when two heads ask for the same free
  output VC and the two arbiters pick different winners (performance only); a flit whose
  header is corrected or discarded can win arbitration in its arrival cycle and give it up,
  and adds one credit-stall cycle to its port's counter.
- A route-table write does not re-route head flits already buffered; the driver writes tables
  only while the fabric is idle.
- The busy count of a port includes its credit-stall cycles (router document, "Performance
  events"), so that stall never exceeds busy when a head waits for a credit on a free VC.
- Router clock gating is conservative: the gate stays on while an output VC is held, a VC is
  active or draining, or an injection is armed, even with no flit present. The four-cycle hold
  after the last activity (the longest credit loop) is by reasoning, not measured.
- A depth-1 ``ori_fifo`` runs at half throughput (no unit uses depth 1). ``flit_data_w`` is
  limited to 120 bits by the error-event syndrome field. A packet addressed to its own router
  is a route error.

Manager interface (MI):

- After loss detection, the response that proved the loss waits at the front of VC0 while the
  MI answers the lost transactions (a few cycles plus one per SLVERR beat): in that error case
  VC0 does not drain at line rate for those cycles.
- Epoch aliasing is excluded by argument (AXI network interface document, "Response
  identification"), not proved: it relies on ``SI_TIMEOUT_LIMIT`` below ``TIMEOUT_LIMIT`` and
  on fewer than 16 timeouts or losses of one slot while a late response is in flight.
- Latency time stamps are 20 bits: a transaction over 2^20 NoC cycles is reported modulo that,
  not saturated.
- Local reads (DECERR, SLVERR) take R-buffer space beat by beat, so their beats interleave with
  other IDs' beats at any beat (AXI4 allows it); every network AR reserves one spare R beat.
- At a request that must wait (same ID toward another destination, or the outstanding limit)
  the issue stage of its direction waits; later requests of that direction wait behind it.
- Quiesce never completes while the manager holds RREADY or BREADY low or never sends the W
  data of an accepted AW (its own interface only). During the fence an AW whose W burst was
  already accepted is still taken. After any reset the crossing's NoC-side request stays high
  for a few NoC cycles, so an MI may briefly report quiesce acknowledged; a quiesce started
  from the register bit needs the endpoint clock running. The crossing's AW-minus-W count
  saturates at +-127 and is only asserted unsaturated while fenced.
- The AR request is two flits on the edge fabric (three on the hub), the AW two (three): a
  16-beat write costs 19 flits on the edge injection link, about 1.05 beats per endpoint cycle
  at 400 MHz, so the streaming-write target holds with a small margin.
- ``ori_ni_mi.sv`` is 631 lines, a little over the coding standard's guide of about 600.

Subordinate interface (SI):

- W pairing is ambiguous under loss (subordinate interface document, pairing rule 12): a W
  packet at the front whose own AW is not stored, while an older AW of its source is, cannot
  tell a late AW from a lost one; after a grace of 64 cycles it takes it as lost. So one lost W
  packet whose successor overtook its AW costs two writes (both answered SLVERR exactly once,
  by a later write's fill or by the MIs' timeouts). A W taken for a poisoned AW's (marker)
  whose own W was also lost costs one more transaction the same way.
- A W packet waiting for a lost AW holds the front of its SI's VC1 (and so every W toward that
  subordinate, back into shared VC1 links) for the 64-cycle grace when a later AW proves the
  loss, for ``SI_TIMEOUT_LIMIT`` ticks when none does, and for ever with
  ``SI_TIMEOUT_LIMIT = 0``.
- After more than 16 lost packets of one source with no W packet of it getting through, an AW
  is stored without an order entry, and the loss of its W packet is not detected by order (the
  entry stays until its slot is reused). The epoch compare is modulo 16: eight or more epoch
  advances of one slot while its stale AW is stored make a newer W look stale.
- The subordinate timeout measures time without progress in a direction; a subordinate that
  keeps answering other transactions but starves one is not fenced, and the MI times that one
  out while the SI's entry stays until the subordinate goes idle. A limit below the SI's own
  queueing (16 writes of 16 beats, about 256 cycles, plus the subordinate's latency) fences a
  healthy subordinate: ``SI_TIMEOUT_LIMIT`` must exceed it (integration guide).
- The fence withdraws AXI valids that were not yet handshaken (it can cut a W burst); this is
  harmless only because the endpoint must then be reset. Clearing the fence before resetting
  the endpoint lets a late response complete a later transaction of the same ID. B or R beats
  whose ID names no entry are dropped without an event.
- At an SI the crossing's acknowledge pin ``qack_o`` falls during an endpoint reset (its
  synchronizer resets to zero) and returns about two endpoint cycles after the release, while
  the register request stays; the crossing document does not state it and no test checks it.
  While the SI's timeout fence is up, its quiesce may acknowledge with requests still in the
  crossing toward the subordinate (the fence rules apply: the endpoint must be reset before
  the fence is cleared); no test quiesces a fenced SI.
- SI-generated R beats and the subordinate's interleave per beat, which fragments R packets;
  SI-generated read answers go one read at a time with a one-cycle gap; a W head waits one
  cycle while an AW of its own source is being written to the store.

Register unit, counters and driver:

- The status-chain tag is one bit: a late response survives if a second access also times
  out before it returns. A stop has no time-out of its own. CHAIN_STATUS.err does not tell a
  node error from a time-out. After an ERR_CLEAR, IRQ_STATUS can stay set for up to N cycles
  (the summary chain's length).
- The counter nodes and error logs are large: on the sensor hub the eight counter nodes come
  to 36,883 cells and the eight error logs to 62,334 (``make synth``), a real load on the
  layout gate. NI_FENCED_CNT exists only at an SI. QUIESCE_REQ bits from the number of
  endpoints up are stored but drive nothing. Freeze and clear take effect about three cycles
  after the CNT_CTRL write.
- The driver's interrupt service reads every node's ERR_STATUS (N chain accesses per call,
  plus four per flagged node); an event that arrives between its capture read and its
  ERR_CLEAR is counted, but its capture or overflow flag is cleared unseen, and the service
  does not read IRQ_STATUS again after its walk. After arming an injection the driver cannot
  read INJ_CTRL back (a once-injection may have fired); an absent port armed with zero masks
  is not detected. Quiesce and injection waits are bounded by counts of register reads, not by
  time.
- An endpoint reset without quiesce loses what is in that endpoint's clock-crossing FIFOs; a
  NoC reset during an APB transfer repeats that transfer after the reset.

Timing:

- Paths with less than 400 ps of slack before placement on the sensor hub after the RTL
  fixes of the SI timers, the SI R path, the AXI4-Lite order FIFO and the MI tag lookup (the
  figures of those fixes come from synthesizing the hub and timing its synthesized netlist;
  the README's table gives ``make synth``'s): the AXI4 SIs' clock-gate enable (327 ps: the
  crossing's R FIFO read pointer through the R lookup into the SI control's ``idle_o``), the
  crossing's R FIFO ``rd_valid`` (378 ps), the MI lookup into its slot table (382 ps), the SI
  write store into the write tracker's count (394 ps); the MI response path (flit port into
  the response merge, the tag counts and the timeout unit) is unchanged. Layout adds wire
  delay and a clock tree of a few hundred ps.
- The SI timers restart from a one-bit progress flag registered from the port handshake: a
  handshake in a tick's own cycle counts for the next tick period, so an expiry can come one
  NoC cycle later than before, still within the documented limit plus one tick period to
  within that cycle.

Memories:

- The memory macro models (``dv/tech``) have no delays, and three behaviours are assumptions
  where the liberty files are silent: the output after an edge that is not a read (the models
  give an unknown word, the wrappers hold the last read word in a register), the write-mask
  polarity, and the collision check, which assumes both clocks of a register-file macro tied.
- The fakeram liberty files have one corner (typical), used at both WC and BC, and require
  50 ps of hold, so hold failures at the macros are likely before clock-tree synthesis. With
  both corners loaded the flow warns STA-1111 on XOR, XNOR and HA cells (the libraries' timing
  arcs differ), so some BC arcs may be missing. Whether
  ``sta_recovery_removal_checks_enabled 0`` takes effect is not checked. ``make elab`` needs
  ``FLOW_HOME`` (it reads the macros' liberty files as black boxes).

Verification gaps
-----------------

- Testbench files are not part of ``make lint`` (Verible formats them; Verilator ``-Wall`` on
  them reports testbench-style warnings).
- Metastability is not modelled; the clock-crossing latency of four read-clock cycles when a
  synchronizer resolves late is by reasoning only. The formal proofs use ideal synchronizers.
- Not tested: errors of three or more bits; errors on two router ports in the same cycle;
  route tables other than the reset defaults under random traffic; SI-Lite exclusive writes
  against an erroring subordinate; scan shifting (no scan chain is inserted here).
- Corrected (single-bit) errors are counted but, by the reliability specification, never
  captured, so the first-error capture is checked against the model's syndrome only for
  uncorrectable errors.
- The one-increment counters are never driven to 0xFFFFFFFF in a test (2^32 events);
  saturation is tested on the MI latency sums. The reference model's error prediction is
  exact for one- and two-bit masks only, and it uses the default hub tables.
- The timeout corner case at the top level sweeps reads only, with the SI's own timeout off
  (with limits as the integration guide requires, the SI answers a slow subordinate before
  the MI times out, so the MI timeout meets a subordinate's response only that way or for
  lost packets); a write at the boundary (its timer starts at the last W flit) is checked at
  unit level only (``mi_timeout_*``). The expected expiry cycle is derived from the documented
  latencies with one cycle of tolerance (the runs met it exactly on both configurations).
- ``top_err_payload_*``, ``top_err_soak_*`` (prescale 7) and ``top_route_parity_hub`` (prescale
  3) leave ``SI_TIMEOUT_LIMIT`` at its reset value, so the SI's limit is 4,096 or 2,048 NoC
  cycles; their margin against a subordinate stall is not analysed. The bench task
  ``timeout_setup`` that they use writes the registers directly rather than through the
  driver. The header-error test's WREADY stall depends on the time the driver takes to arm an
  injection (about 2,000 NoC cycles, 4,400 behind an interrupt service); the test measures it
  and fails if it reaches the SI's limit.
- The top-level quiesce test checks that no request reaches the subordinate during the 200
  NoC cycles between an SI's acknowledge and the endpoint reset, not over the whole
  acknowledged period. The crossing bench checks the fence lift at the release of a reset only
  in rounds where the pin request fell during that reset (3 of 30 rounds of
  ``cdc_quiesce_mi_mixed``; the bench fails if none does).
- Freeze, clear and enable of the counters are checked at the top level on one router of the
  edge fabric (18 counters) and four of the sensor hub, under light traffic (at most four
  transactions per MI, subordinates ready a fifth of the time); the check requires only one
  counter of each kind to grow after the unfreeze (on the edge's snapshot router some NI
  classes never move). Exact busy and stall values are checked at router level only.
- Every status-chain read costs about 175 NoC cycles (five APB transfers at 100 MHz through
  the crossing); the end-of-test check of every error counter (320 reads on the edge fabric)
  takes about 100 s of every edge top-level test's run time. Arming one injection costs about
  2,500 NoC cycles, so the edge single-bit test runs extra rounds of traffic until ten are
  armed. The counter test prints wall time through ``$system("date")``.
- The cells' own concurrent assertions are not part of the formal proofs (Yosys reads them
  with ``SYNTHESIS`` defined); the harnesses restate the properties.
- CI time: the aim of about ten minutes is missed. ``.ci/run`` prints wall and CPU time per
  target; in a fresh clone on this 8-core machine with an empty HOME the whole run took
  32 min 17 s wall (148 tests passed): test 1,934 s wall (14,511 CPU-s), lint 157 s (238
  CPU-s), elab 161 s (240 CPU-s), formal 153 s (100 CPU-s), the four side by side; about 251
  CPU-minutes in all, so a 2-core machine needs about two hours, at the limit. Two attempts at the source did not pay and were not kept: the routers
  as one shared module body with constant straps (Verilator 5.052 still generates code per
  instance; builds 3 to 11 % slower) and the endpoints and status nodes likewise (13 % less
  C++ on the edge top, 2 to 16 % more simulation CPU); Verilator's hierarchical mode fails
  with ``--timing``. Kept: a lighter top-level bench (11 to 13 % less CPU per top-level test),
  one build for the six clock-crossing FIFO tests, and the counter test's run from 946 s to
  about 325 s. A profile of the top-level tests gives 22 to 30 % to copying sampled values of
  the concurrent assertions and about 20 % to the AXI interface members' triggers; most of
  their time comes from the endpoint clocks' distinct random phases (with one shared phase
  ``top_hub`` takes 9.5 instead of 25 CPU-s), which would change what the tests exercise and
  is not done.
