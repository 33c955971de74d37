Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason each. Each
weakness found by a test, a review or by reasoning stands here until it is fixed.

Failing tests
-------------

``dv/tests/known_failing.txt`` lists the tests that may fail ``make test`` without failing
it, and the one missed target that ``make test`` checks by name; it must always match this
section. Each stays in the suite:

- ``torus_saturation_ratio`` (not a test: the ratio that ``make test`` computes from the
  RESULT lines of ``network_perf_torus`` and ``network_perf_edge``,
  ``dv/tb/network/ori_net_perf_ratio.sh``): the torus accepts 0.656 flits/node/cycle before
  its average latency passes three times zero load, the mesh 0.608 in the same run, a ratio of
  1.08 against the target of at least 1.5 (architecture, "Torus with dateline VCs"). First
  attempt; the cause is not analysed (see "Missed targets"). A ratio that cannot be computed
  (a missing run or RESULT line) still fails ``make test``.

- ``top_err_payload_edge``: its checks predate the AXI5 extensions, which the edge fabric's
  AXI4 interfaces now have. By the AXI network interface document ("AXI5 poison and data
  check") an AXI5 SI writes a beat poisoned in the network with WPOISON and its data (the B is
  the subordinate's), and an AXI5 MI returns a poisoned R beat with RPOISON and RRESP as
  received; the test still expects WSTRB 0 on the beat and SLVERR for the write, and an R beat
  answered SLVERR, and the top-level scoreboard predicts WPOISON and RPOISON only for the
  poison the AXI agents send, so it reports the network-born poison as unexpected ("W1 not
  SLVERR", "beat 5 written with WSTRB 0xff", "WPOISON on beats 0x0020, expected 0x0000",
  "RPOISON 1 on beat 0, expected 0", "0 reads affected, expected 1" in the last ``.ci/run``).
  The run shows the behaviour that the specification gives (WPOISON on exactly the injected
  beat, RPOISON on the damaged R beat). The rewrite needs the error scoreboard to attribute
  WPOISON and RPOISON beats at AXI5 interfaces to injections as it attributes error
  responses, and the refmem to treat a poisoned beat's bytes as unknown; not done. The same
  gap means no top-level test checks a network-born poisoned beat at an AXI5 interface (the
  sensor hub's ``top_err_payload_hub`` checks the SLVERR behaviour without AXI5; the AXI5 tests
  check poison sent by the agents).
- ``top_err_soak_hub`` failed in the last ``.ci/run`` (seed 1): two uncorrectable payload
  injections on VC0 (router 6 port 3, router 5 port 0) with no transaction attributed to them
  by the error scoreboard ("0 transactions attributed, expected 1"); it passed in the run before
  this work (no helper of this work ran it; the changes to the error scoreboard for the AXI5
  events and for the injection site are candidates). Not analysed.
- ``rel_inject_router_edge_r5`` and ``rel_inject_router_hub_r5`` (the router's error-injection
  bench): since the torus change an injection armed on VC 2 at router 5's output ports 0, 3
  and 4 never fires within 4,000 cycles, and the every-flit windows on VC 2 flip no flit;
  every other VC and port passes. Found at integration: the test passes on the partition and
  strap change before the torus and fails on the torus change alone (before the link-layer and
  AXI5 merges), so the cause lies in the torus change of the router (its output-VC table, VC
  allocation by output VC or switch allocation) or in what the bench assumes of it; it was not
  analysed. The router, network and top-level tests of the mesh and the hub pass on the same
  RTL (``router_random_*``, ``router_errors_*``, ``network_perf_edge``, ``top_random_edge``,
  ``top_hub``), so whether VC 2 flits at those ports are affected outside this bench is not
  known.

``top_err_header_edge`` and ``top_err_payload_edge``, listed before because with the link
layer on the edge fabric their injections on a link were replayed and the poison and drain
they check could not be reached, now arm their injections at the site before the replay
buffer (reliability document, "Error injection"). ``top_err_header_edge`` passes and left the
list; ``top_err_payload_edge`` passed on the link-layer change alone and fails since the AXI5
extensions were turned on for the edge fabric (above).

Missed targets
--------------

- Torus saturation (architecture, "Torus with dateline VCs"; ``network_perf_torus`` beside
  ``network_perf_edge`` in one ``make test``): accepted load before three times zero load
  0.656 flits/node/cycle on the torus against 0.608 on the mesh, 1.08 times the mesh's
  against at least 1.5; first attempt. Not analysed; by reasoning only, both fabrics level off
  well below their link limits for uniform random traffic (about 1 flit/node/cycle on the
  mesh's bisection, 2 on the torus's), which points at the routers or the flit ports rather
  than the links, and the second VC of a class is used only after a dateline, so it adds no
  buffering a packet can choose. The other torus figures are met: farthest pair (router 0 to
  10, 5 routers) 13 cycles against at most 14, corner to corner 9, 12.94 cycles at 0.1
  flits/node/cycle against a zero load of 12.25 (within 25 %).
- AXI4 MI partition of the sensor hub at synthesis (``make synth-mi``, the MI with its flit
  port, hierarchical synthesis as in ``make synth``): 42,967 cells (router 2: 42,953; the
  AXI4-Lite MI 41,966) against the aim of at most 36,000, and above the requirements' limit
  of 40,000 per partition; the MI alone 38,244 (40,740 before). Two cuts were kept: one
  address compare port shared by AW and AR (decoder 7,937 to 6,121 cells) and a per-slot head
  flag in the tag table (8,619 to 7,721). Measured and not kept: one shared tag lookup (more
  cells), expiry by equality (no gain, changes behaviour when the limit is rewritten); the
  latency time stamps cost about 2,180 cells (a feature); the tag table's per-entry state
  (864 bits) is below the 1,024-bit threshold of the memory rule, so it stays in flops.
  Closing the gap needs a change of the specification (latency stamps, outstanding slots,
  regions) or of the MI's structure. After the two cuts this is listed as a miss.
- Distinct partitions of the sensor hub: 15 (seven router-node port sets, four NI kinds, three
  crossing kinds, the register unit) against the aim of at most eight; 19 before the straps.
  The port set and the endpoint kind stay parameters (the shape); a router of a smaller port
  set built as the five-port one would exceed the partition limit (the 3-port router node is
  31,126 cells).
- Edge top-level build with the straps (``top_random_edge``, ``dv/run_test.sh``): the
  generated C++ grew from 268,969,743 to 282,106,133 bytes (+4.9 %), since that build inlines
  every module and so still makes a class per position; build CPU 935 s before, 1,231 s after
  on a machine about seven times more loaded, so not comparable. With the Verilator control
  file that keeps the units out of inlining (``dv/sim/verilator_sim.vlt``) the C++ is 188 MB
  with 9 router classes for 16 routers, but that variant's compile and simulation times were
  not measured and the edge tests do not use it.
- CI budget: the whole ``.ci/run`` within 100 CPU-minutes and 75 minutes of wall time on two
  CPUs, and within an hour on eight: missed. The last run (the tree with the torus, the AXI5
  extensions, the link layer's marks and the partitions, before the last bench and review
  changes; 8 cores shared with other simulator builds, load 10 to 36) took 71 min of wall time
  for make test with coverage (21,983 CPU-s, 214 tests, 75 builds) and about 441 CPU-minutes
  in all (elab 1,139 CPU-s and 1,716 s of wall time, the torus configuration's elaboration the
  largest; mutants 2,298; lint 554; formal 163); a run on an unloaded machine was not made. The
  torus adds a fourth configuration to lint and elab and its network benches to make test.
  Earlier best figure: about 331 CPU-minutes
  (twice: the confirmation run on the landed tree, all six targets passing, took 55 min 7 s
  on 8 cores shared with a layout run and 19,870 CPU-s; the first, below, 19,860)
  (``.ci/run`` in a fresh clone, 8 cores, empty HOME: 45 min 12 s; test 16,672 CPU-s, of
  which 13,594 in 71 simulator builds; mutants 2,345; elab 350; lint 339; formal 140;
  coverage report 14). The run before this round took about 285 CPU-minutes on a smaller
  suite (191 tests, the edge fabric without the link layer); the link layer on the edge
  fabric makes every edge network and top-level build larger, and Clang's gain on the
  generated RTL files is offset by its slower compile of the test classes. Not measured on
  two CPUs: at about 331 CPU-minutes such a run would take over two and a half hours, beyond
  the two-hour limit of such a machine. Details in "Verification gaps", CI time.
- ``make mutants`` within about 15 CPU-minutes: 2,345 CPU-s (about 39 CPU-minutes) in the
  last ``.ci/run``, mostly simulator builds of the mutated copy (the sensor-hub top-level
  build for the one mutant that only a top-level test reaches is the largest).
- Coverage, the test plan's cover points (no threshold in this release; last ``.ci/run``:
  route 80 of 80, resp 11 of 11, irq 2 of 2, shape 208 of 232 bins, of which the 24 WRAP
  bins of illegal lengths are out of the plan; ``OrderFifoFull`` hit in the SI unit bench,
  not at the top level): occupancy 1,039 of 1,711 bins, of which at most 1,282 are in the plan; the per-link
  analysis of which VCs the routes carry, and of which levels each fills to, is not done, so
  the reachable bins and the tests that would reach the missed ones are not known. Error
  class 87 of 123, 102 in the plan: the single-bit error tests now prefer injections for bins
  not hit yet and ``top_route_parity_sweep_hub`` provokes route errors at 9 of the 14 route
  bins in the plan; the route bins of VC1 (a W
  head that reaches a corrupted entry before its AW) are not provoked by any test.
- Sensor-hub area (``make synth SYNTH_DESIGNS=hub SYNTH_STAGE=1_synth``, after the interface,
  crossing, memory and clock-gate changes): the hub is 540,975 cells against the target of at
  most 338,000 (60 % above), and the two AXI4 MIs are 40,597 and 40,621 cells against the
  target of every unit below 40,000 (their tag table 8,803, address decoder 7,848 and own
  logic 6,836 are the largest parts); every other unit is below 40,000 (per unit instance in
  the integration guide, "Synthesis and timing"). The routers (137,307), MIs (120,832) and
  SIs (89,077) are 64 % of the hub, the status nodes (94,868) 18 %. No cut that keeps every feature,
  check and latency cycle closes the gap; it needs a change of the specification (outstanding
  transactions, address regions, counter widths) or of the router's and NIs' structure.
- The unit cells of ``make synth`` come from instance names: the combinational cells of the
  chain stops and of the NI flit ports' injection side are counted as top-level logic
  (13,743 cells), so those two units read low.
- ``make synth`` of the edge fabric was not rerun to a result on the changed RTL (its figures
  are of the earlier RTL): a run of the shipped fabric with the link layer (``make synth
  SYNTH_DESIGNS=edge SYNTH_STAGE=1_synth SYNTH_CORES=2``, on the RTL before the partition
  modules) was still flattening after 2 h 10 min of wall time and about 25 min of CPU on a
  machine loaded 16 to 33 and was stopped; no cells per unit and no paths exist from it. A
  target that names the worst paths of given instances (``make synth-paths-<d>``) was tried
  on the register unit's netlist only.

Not measured:

- Timing after layout of the whole hub. ``make synth`` timed the hub's synthesized netlist
  after the interface, crossing, memory and clock-gate changes (no wire delay, ideal clocks):
  clk_noc +290.5 ps at WC (SI 4's crossing R FIFO read pointer into its NI clock gate's
  hysteresis register), endpoint clocks +1,346.4 ps or more, clk_cfg +6,790.9 ps; hold at BC
  +1.4 ps at a register-file macro's write-data pin of SI 2's write store (before clock-tree
  synthesis and hold repair), +30.8 ps elsewhere. The edge: the earlier RTL only (+174.8 ps;
  hold -1.9 ps at a macro pin). Only the partitions of ``make pnr`` are timed after layout.
- ``make synth`` has not been run on the edge fabric with the link layer, which adds 12,720 cells to each router (52,141 to 64,861 for router 5,
  ``make synth-router``; the other routers and the 16 link-layer logs, NI senders and
  receivers not measured): its area, and the timing of the link layer's paths (the receiver's
  checks beside stage 1, the gate enable's wake-up compares), are not known; nor are those
  of the torus, the sender's detector in stage 2, the straps' route compares and the AXI5
  parity logic.

Features not yet built
----------------------

- Sensor-hub layout (``make pnr``): not passed, after its second attempt; release 1.0 is not
  declared. What stands:

  * The RTL now defines the partitions (``ori_noc`` is built from ``ori_noc_router_node``,
    ``ori_noc_ni``, ``ori_axi_cdc`` and ``ori_noc_cfg``, integration guide, "Partitions and
    straps") and the layout settings of all 15 distinct hub partitions exist
    (``syn/pnr/<partition>/``). Four one-instance modules in ``syn/pnr`` fix the hub's
    parameters and types for the flow (which cannot set a type parameter); they add no
    connection and no logic.
  * Signed off: only the register unit in its earlier form (``ori_pnr_cfg``, rerun with the
    cache: 2,760 cells, 409.8 um2, 31.6 % utilization, setup +1,050.4 ps at WC, hold +27.4 ps
    at BC, no DRC violation, no unrouted net; 1 h 32 min 52 s of wall time and 40 min 38 s of
    CPU on a machine loaded 16 to 33, detailed routing 1 h 23 min at 3.15 GB peak). The new
    register unit ``ori_noc_cfg`` reached global routing (27 min 14 s, 8 min 3 s of CPU,
    0.45 GB) and was stopped in detailed routing; its cache entry resumes from there.
  * Synthesized only (cells): router nodes r0 27,540, r1/r2 32,170, r3 30,971, r4 27,579, r5
    32,020, r6 30,069, r7 30,739; crossings MI AXI4 10,300, MI AXI4-Lite 10,278, SI 10,372;
    register unit 2,654. The four NI partitions were not synthesized by ``make pnr``; the
    AXI4 MI with its flit port is 42,967 cells by ``make synth-mi`` ("Missed targets"), so
    that partition cannot be laid out within the requirements' 40,000.
  * No router node or NI was routed: their detailed routes need about 10 GB each and a free
    machine, which this work did not have. ``pnr-top`` fails: every router shape has the same
    macro name, and the hub's parameterized instances cannot be mapped to the partition
    macros yet (RTL or flow work).
  * The smoke test with the partitions' clock gates operating and the routed design's delays
    (``make pnr-smoke``: each routed partition's RTL in Verilator and its routed netlist in
    Icarus Verilog with the flow's SDF, outputs compared cycle by cycle) passed on the routed
    register unit at WC and BC over 2,000 NoC cycles (250,909 known bits compared, 0
    differences, 246 output toggles), and failed with 2,000 differences on a copy whose
    driver of ``clkgate_en_o`` was made an inverter (``make pnr-smoke-plant``, a deliberate
    test bug on a copy under ``build/``). That planted change inverts an output that never
    changes, the weakest case; no change of an internal gate was tried. The smoke stimulus is
    random and breaks the protocols, so the RTL side runs with its assertions off and covers
    little (about one APB transfer per eight configuration cycles). The router and NI smoke
    settings have never run. Icarus does not evaluate timing checks; state-dependent delays
    of the SDF are made unconditional (the last entry wins) and timing-check entries are
    dropped in the copy it reads. Crossings are simulated with the endpoint clock at 4,000 ps,
    half a period out of phase with the NoC clock, not at arbitrary phases. The smoke
    simulation runs at about 10 cycles per CPU second for 2,800 cells, so a router node would
    take about an hour (extrapolated, not measured). The smoke test through the C driver on
    the assembled hub netlist was not built (no assembled netlist exists).
  * Partition results are kept outside the work tree (``/var/tmp/ori_pnr_cache/<p>-<key>``,
    the key a hash of the partition's sources, settings and flow version): an unchanged
    partition is reused and a stopped one resumes at its last completed step (checked on the
    register unit). The key covers all of ``rtl/``, so any RTL change lays out every partition
    again. A flow failure shows in the make target's exit status, not in the table. The total
    time of a full run from nothing is not measured.
  * Strap inputs are ports of each partition; the partition SDCs do not yet declare them
    quasi-static (false paths or case analysis).
- Link layer with retry on the sensor hub: off (``HubCfg``: its area is kept for the layout
  gate; a hub with the link layer is not offered), so the hub's error soak and interrupt tests
  run without it and only the edge-compute fabric's top-level tests (``top_err_soak_edge``,
  ``top_link_soak_edge``, ``top_link_stuck_edge``, ``top_link_regs_edge``) exercise the link
  layer at the top level. The link-layer log's injection registers were decoded at node
  offset 0xF00 + 16p instead of the specification's 0xD00 + 16p (``LinkBlockInj0``), found by
  ``top_link_regs_edge`` and fixed; no unit test of the link-layer log's registers exists.
- The testbench's size: ``dv/`` holds more SystemVerilog than 1.25 times the hand-written
  RTL. Counted with ``wc -l`` over every ``.sv`` and ``.svh`` file: ``dv/`` 44,569 lines,
  ``rtl/`` ``.sv`` files without the generated register block (``ori_regs.sv``,
  ``ori_regs_pkg.sv``) 20,539 lines, a ratio of 2.17 (the limit, 1.25, allows 25,674 lines).
  The NI node harnesses, the formal benches and harnesses, the AXI address-channel maps, the
  bench watchdogs and the test selection of the counter and link-pair benches were merged
  (42,513 lines before, 42,225 after the merges; the tests of the link layer at the top
  level, the coverage tests and the error scoreboard's matching then added about 2,300);
  copied runs of 12 or more lines (``duplicates --min-lines 12``) went from 151 pairs to 140
  at the merges, 102 of them between the ``dv/tests/*/test.f`` lists, which the build sharing
  compares; what remains is not copied code but separate benches and tests, so the limit is
  not met by removing copies alone.
- Copied runs of 12 or more lines remain in ``dv/`` (the ``duplicates`` tool over ``dv/``:
  140 pairs, 151 before): 102 between ``dv/tests/*/test.f`` lists, which the build sharing
  keys on and which were left as they are; 15 in the top-level, clock-crossing, netlist and
  technology benches, not reworked; 23 in the other benches, most of them port lists of
  different modules that match by shape only, and two of the same text: the fabric
  declarations of the end-to-end and MI network benches, and the MI node instance of the MI
  unit and network benches (separate top modules with separate file lists).
- The router, error-log, reliability, link-router and register benches keep their own
  watchdog blocks; the shared ``ori_tb_watchdog`` is used only by the benches whose tests
  were rerun with it.
- The AXI address-channel map (``ori_axi_if_map.svh``) is also compiled into the top-level
  and clock-crossing AXI benches. After the change the 16 tests of the ``top_random_edge``
  build, the 15 of the ``top_hub`` build and the seven clock-crossing AXI tests were rerun,
  with pass and fail as in ``dv/tests/known_failing.txt``; ``top_random_edge_macro`` and
  ``top_random_edge_yx`` (their own build) were not rerun, and the RESULT lines of the
  top-level and clock-crossing tests were not compared with a run before the change.
- Second-release features not built: online route-table reconfiguration around failed links
  (table routing on the mesh and torus, out-of-service links, the driver's reroute), quality
  of service (header urgency, urgency arbitration, QoS generators, outstanding limits, AxQOS to
  the subordinates); the torus at the top level (see "Design weaknesses", Torus). Their shared
  definitions (header urgency, table mode) are not yet in the packages. The torus and the AXI5
  poison and data check are built.
- The SDC has no clock-gating constraints of its own: ``ori_tech_clkgate`` maps onto the
  platform's integrated clock-gate cell under ``SYNTHESIS``, whose liberty description carries
  the gating checks; the timing runs time the gated clocks as ideal clocks before placement.

Design weaknesses
-----------------

Flit, link and router:

- With the link layer off (the sensor hub), errors on the link's valid and
  credit wires are not covered: a lost credit pulse shrinks a VC for good and a spurious one
  overruns a buffer. Errors in router control state are not covered in either setting.
- Link layer with retry (link document), found in its tests and by reading: a backward or
  forward control codeword hit by four or more bits can pass its check (distance 4); the
  sender accepts an acknowledgement up to the highest number it wrote, where the tighter bound
  of the last number sent would also hold on a correct link, so a word surviving four or more
  flips could free entries of a replay in progress; credits are usable one cycle after their
  update arrives (credit loop 4 cycles between routers, 5 toward an NI, so on the hub one VC
  to an NI streams 4 flits in 5 cycles); ``GateHoldCycles`` (4) is shorter than that 5-cycle
  loop (power only); a flit injection in every flit of a VC also corrupts its replays and the
  link ends failed; forward control-word injection applies only to words carrying a flit, so
  a spurious valid on an idle word cannot be injected; a failed link is only reported (no
  rerouting); uncorrectable header and payload errors on a link are reported as link events,
  not as router error events; the receiver adds a payload decoder in stage 1 beside the
  router's stage-2 one; replay-buffer-full stalls count as credit stalls; the NI's injected
  flit counts exclude replays. With the link layer off each link type carries a one-bit
  ``lnk`` field, driven 0 and read by nothing. The clock-gate wake-up of the link layer adds
  to each router's gate enable, per present port, a 9-bit compare (receiver) and a 20-bit
  compare (sender) of link wires with registers and an armed-injection term, ORed with the
  other arrivals into the gate's latch enable: a wider OR than without the link layer, whose
  timing is not measured (``make synth`` was not rerun). The receiver's compare is against the
  previous clocked cycle, so every new sequence number on the link (each flit, and the idle
  word after it) wakes the gate for one cycle plus the hold count, even where nothing else
  needs the clock (power only). The sender keeps the last good word's nack, generation and
  check bits (8 flops per port) for this compare alone.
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

Link layer, errors that enter the link (link document, "Errors that enter the link"):

- A detector at each sender (``ori_link_pre_det``) marks a flit whose header or payload
  codeword is uncorrectable as offered (``pre_hdr``, ``pre_pl`` in the checked forward control
  word, kept per replay entry), and the receiver passes a marked flit, or a poisoned flit
  with a damaged payload, to the error path instead of a NACK. It adds about 13 logic levels
  to router stage 2 after the crossbar (the payload decoder's XOR tree and flag, a select,
  one XOR into the check bits); stage 1 gains two AND-OR levels on the receiver's accept.
  Neither depth was timed (no ``make synth`` or ``make synth-router`` ran on this RTL).
- Not marked, so still a NACK loop that ends in a failed link: an upset in the replay
  buffer's own flops; a header damaged before the link by three or more bits into a
  correctable codeword with the wrong VC field. The NI's marks come from its injection mask
  (``PreExt``), so an upset inside the NI's own registers is not detected there.
- A poisoned flit whose payload is damaged on the link raises ``LinkErrPl`` and counts in the
  link log without a NACK (its payload is not replayed clean). The scoreboard of the
  link-pair bench does not compare the payload in that case.
- Pre-existing, not fixed: the stage-2 poison path re-encodes the header from its stored bits,
  so a header upset in a VC buffer together with an uncorrectable payload leaves as a valid
  codeword of a wrong header. A header error that arises before a link is reported at the
  next router's input, as without the link layer.
- ``top_err_prelink_edge`` always damages the read's R head flit (the injection is armed
  before the read), so its read is answered SLVERR on every beat by the MI timeout; a
  poisoned single R beat on a router-to-router link is left to ``top_err_payload_*``, whose
  damage is on the link into the NI. The defect was reproduced on the link-pair bench with a
  copy of the old receiver (a deliberate test bug), not at the top level on the old RTL.
- The sender's mark rule is proved in two parts (``link_pre_det.sby`` proves the detector's
  verdict against the code, ``link_sender.sby`` the marks against the detector's output);
  both run in ``make formal`` and must keep the same configurations. The sender's own
  ``PreMatchesFlit`` assertion is not in a proof (the RTL's assertions are read with
  ``SYNTHESIS`` defined). A detector that takes a nonzero even-weight syndrome as
  uncorrectable passes ``link_retry_prelink_edge`` (no test makes an error of three or more
  bits) and is caught by the proof only. The NI's detector has no proof of its own.

AXI5 poison and data check (AXI network interface document, "AXI5 poison and data check"):

- Poison travels per beat, so on data wider than 64 bits (no shipped width) one poisoned
  64-bit granule poisons the whole beat. Only addresses carry check bits (no AxID, AxLEN or
  other fields). A beat poisoned at the ingress is not logged again if it later meets an
  uncorrectable payload error in the network (ports skip flits already poisoned).
- ERR_CAP_INFO carries no failing lane or address for the AXI5 events, and no configuration
  register tells software which endpoints have the AXI5 extensions.
- The parity logic adds about four XOR levels on the MI path from ejection into the R buffer
  and on the SI paths from R intake and from the W and request unpackers; not timed. The hub's
  area after the change is not measured (a flattened flop count: 60,685 bits before, 60,719
  after, which overstates the growth); without AXI5 the crossing zeroes the AXI5 fields at its
  FIFO inputs so that synthesis removes their bits (checked on a small Yosys case only).
- On the edge fabric every manager and subordinate must drive correct check bits, or an
  ``ori_byte_parity_gen`` must sit at the boundary (integration guide).
- ``poison_rsp`` events are checked as a range (one per transaction up to one per poisoned
  beat), since the model does not know how the SI packs a burst into R packets; WPOISON
  expectations and subordinate injections are matched per SI address in send order, which
  holds for one manager and ID. Not tested: RPOISON together with an error response from the
  subordinate; a poisoned head or strobe flit with AXI5 on; an address-check failure together
  with a data-check failure or a decode miss on one request; AW and AR address-check failures
  in the same cycle at one MI; a planted RTL bug.
- ``ori_ni_mi``'s two address channels share one compare port: after an AW and an AR are
  taken in the same cycle the AW reaches decode one cycle later and both channels are not
  ready for one cycle; no figure measures reads and writes streaming together, and the timing
  of the shared compare path is not measured.

Torus (architecture, "Torus with dateline VCs"):

- The torus runs on the network bench only: no top-level test (random AXI, streaming, the
  error soak, the reference placement) and no covergroup bins of the VC step or the
  datelines; ``ori_top_harness`` instantiates only ``ori_noc_edge`` or ``ori_noc_hub``, and the
  top bench's configuration index clashes with the model's (index 3 is the test ring in the
  model, the torus in ``ori_cfg_pkg``). No test runs the torus with the link layer (bench
  configuration 6). ``make synth`` has not run on it, so its cells per router are not
  reported beside the mesh router's.
- The network bench does not check which sub-VC a flit takes on each link or at ejection; the
  torus tests check delivery, order and per-VC credit balances, and ``router_route_torus``
  checks the route and VC-step function, not the input unit's output-VC table.
- INJ_CTRL keeps its two-bit VC field, so on the torus error injection reaches physical VCs 0
  to 3 only, not the requests' VCs 4 and 5. The configuration readback has no field for the
  VCs per class (the register block was not regenerated); the driver infers two from the
  topology, and sizes the link credit field from the VC depth alone (right on the torus only
  because depths 4 and 6 both give 3 bits).
- A router's Local input has sub-VC 1 buffers that the NI never fills (three buffers of four
  flits per router). The NI ejection merge of a class's two VCs, one whole packet at a time,
  is argued deadlock-free by reasoning only. The VC allocator arbitrates over 10 requests per
  output VC instead of 5, and the straps add output-VC multiplexers; not timed.
- Every pair is one cycle above the pipeline's ``2 per router plus 2`` (mesh 17 for 7
  routers, torus 13 for 5), within the ``2 per router plus 4`` budget, as on the mesh before.
- ``err_evt_t.vc`` and the error capture's VC field are three bits on every configuration;
  the extra bit is constant zero on the mesh and the hub (its flop should be removed by
  synthesis; not checked).

Partitions and position straps (integration guide, "Partitions and straps"):

- Route computation compares each destination's constant coordinates against the strap
  coordinates: in a scratch synthesis of the route unit alone (not a make target) the path
  from ``dst_i`` grew from 81.4 to 133.7 ps and 7 to 29 cells; the whole router's stage 1 was
  not timed. The NI's ejection destination check compares against a strap too (not timed).
  The route-table reset entries are read from the straps until an entry's first write (a
  written flag per entry, since the cells have no asynchronous-load flop); its area is not
  synthesized.
- ``ori_network`` (the network bench's router-only network) and ``ori_noc`` both hold the
  loops that join router ports; the two must be kept alike.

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
- The W buffer's data and the SI's R beats come from a register-file macro output into the
  VC1 and VC0 flit payloads under ``SYNTHESIS``: a longer path than from a flop, not timed; no
  top-level test runs the hub on the macro models (only ``top_random_edge_yx`` and
  ``top_random_edge_macro`` run on them, on the edge fabric).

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
  out before it returns. A stop has no time-out of its own. A read of IRQ_STATUS right after
  a clear's PREADY sees the cleared state by timing reasoning (the summary chain's length is
  below the APB crossing's return), not by a test. The busy counts of the chain (N+3 cycles
  per access and so on) were measured on the register benches, not at the top level.
- The counter nodes and error logs are large: on the sensor hub the eight counter nodes came to
  36,883 cells and the eight error logs to 62,334 (``make synth``, before the RAS changes, which
  add about 100 cells per error log and, with the link layer on, about 4,100 per router position
  for the link-layer log), a real load on the layout gate. NI_FENCED_CNT exists only at an SI.
  QUIESCE_REQ bits from the number of endpoints up are stored but drive nothing. Freeze and
  clear take effect about three cycles after the CNT_CTRL write.
- The interrupt service reads the error group status and visits only the flagged nodes, and
  error-status and capture bits are write-1-to-clear, but an event of the same bit that
  arrives before the service's write-back merges with the flag it read and is cleared with
  it; it stays pending only as the overflow flag, so the timeout interrupt falls
  (``rel_log_race_edge_r5``: 3 of 9 timing offsets). The service stops after 4 walks. The
  driver's HAL reports no bus error, so a failed node access is found through ``NODE_ERR``;
  a batch of raw accesses checked once names only the first failed address. A counter that
  saturates while another counter of the same node is still at 0xFFFF does not set the
  counter-overflow flag again. After arming an injection the driver cannot read INJ_CTRL back
  (a once-injection may have fired); an absent port armed with zero masks is not detected.
  Quiesce and injection waits are bounded by counts of register reads, not by time. The
  link-layer log (node offsets 0xC00 - 0xFFF) is built only with ``link_retry = 1``, now on
  the edge fabric; no unit bench and no top-level test reads it (Verilator ``-Wall`` and
  slang lint of the edge configuration, ``make lint-verilator-0 lint-slang-0``, passed with
  it; ``make elab`` was not rerun); it stores 32-bit masks and 8-bit
  sequence numbers where the link document's codewords are 12 and 20 bits with 3-bit
  sequences (about 50 flops per port). The driver's link-word layout takes the credit-count
  width from ``vc_depth`` (it reads no NI buffer depth): on a configuration whose NI depth
  needs a wider count its field masks would be wrong (both shipped ones are right). The
  driver's ``ori_noc_link_inject_arm`` does not reject mask bits beyond the codeword widths
  (the hardware ignores them).
- An endpoint reset without quiesce loses what is in that endpoint's clock-crossing FIFOs; a
  NoC reset during an APB transfer repeats that transfer after the reset.

Timing:

- Paths with less than 400 ps of slack before placement on the sensor hub after the RTL fixes of
  the SI timers, the SI R path, the AXI4-Lite order FIFO and the MI tag lookup (the figures of
  those fixes come from synthesizing the hub and timing its synthesized netlist; the README's
  table gives ``make synth``'s), before the clock-gate enables were rebuilt from registers
  (which removes the SI's ``idle_o`` from the NI gate's enable, the worst of them at 327 ps):
  the crossing's R FIFO ``rd_valid`` (378 ps), the MI lookup into its slot table (382 ps), the
  SI write store into the write tracker's count (394 ps); the MI response path (flit port into
  the response merge, the tag counts and the timeout unit) is unchanged. Layout adds wire delay
  and a clock tree of a few hundred ps.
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
- Two saturating event counts are reached only in unit benches: the MI event unit's
  (``mi_stray_edge``: stray heads on VC1 and VC2 in every cycle) and the SI control unit's
  answer count (``si_ctrl_events``: a B and an R answer in every cycle). By reasoning, not
  checked by a test or a proof, the assembled NIs cannot produce those input patterns for 16
  cycles in a row (one link into the MI; read answers of the SI at least two cycles apart and
  B answers sharing the response packer with R packets), so the saturation arms are safety
  logic there. They are counted, not excluded.
- The preference for error-class bins not hit yet (``+top_inj_bins``) is used by
  ``top_err_single_hub`` and ``top_err_single_edge``, which were run with it and passed.
  ``top_err_soak_edge`` keeps its random picks: it was not run with the preference (one edge
  build with coverage was killed for lack of memory on the shared machine).
  ``top_err_soak_hub``, a known-failing test, keeps its picks so that its failure is not
  changed by a stimulus change.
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
- With the node registers memory mapped, a status-chain access is one APB transfer (8 clk_cfg
  cycles of PREADY low through the window, ``regs_window_top_hub``); the driver's checked
  access is two. Arming an injection is now so fast that a fixed-time injection hits the same
  flit in every run: tests that arm at a fixed cycle may need random starts
  (``top_err_payload_hub`` got one). The counter test prints wall time through
  ``$system("date")``. The indirect window's overrun and address checks went with those
  registers; a misaligned node offset can no longer reach a node.
- Link layer with retry at the top level (``top_link_*``, ``top_err_soak_edge``, by their
  design): what an injection adds to the link-layer log is predicted by the
  model's link pair running the same injection in isolation (``ori_top_link_pred``), not by a
  model of every link cycle by cycle, so the prediction holds only while the reuse gap keeps
  injections of one link apart (3,000 cycles; two errors within one replay are tested on the
  link-pair bench only); the flits sent again are checked against a range (replays started to
  4 times that), not exactly; the control-wire injections flip one bit; a record's LINK_CAP is
  checked for kind, log port and the sequence-number relation of its kind (received 0 for a
  control-check error, received = expected for a header or payload error), not the absolute
  numbers, except in ``top_link_regs_edge`` and ``top_link_stuck_edge`` on links that carried
  no flit before; the stuck link is stuck on its backward path only (a forward path stuck in
  every cycle fails by replays without progress, tested on the link-pair bench only);
  transactions held behind a dead link and answered by the MI timeout are not tested; only
  the edge fabric, one seed each.
- The error scoreboard's and injection sequence's link-layer changes were not run on the
  sensor hub or with the link layer off (``top_err_*_hub``, ``top_irq_group_hub``,
  ``top_err_soak_hub``, the ``rel_*`` network runs with the harness change): by reading, their
  predictions without the link layer are the ones before; the soak's RESULT line is now named
  after the test (``top_err_soak_hub_transactions``). ``top_err_single_edge`` was not run with
  these changes.
- Network bench link errors (``network_perf_edge_retry_err``, ``+NET_INJ_PER``): only flit
  injections (two bits of the header or payload codeword); no control-wire errors (the bench
  has no link-layer log); two injections of one sending port are at least n/2 flits apart,
  so overlapping errors and errors in replayed flits are not produced; the figures under
  errors come from one seed and are compared with an error-free run of different traffic.
- Link layer with retry: the link-pair, router and formal checks cover errors of up to three
  bits per codeword; the proofs cover the hub receiver, the hub sender with lookahead 1 and
  the edge sender with lookahead 2 at depth-4 k-induction, read internal signals, and assume
  credible credits and acknowledgements from the receiver; the pair bench grants from the
  model's ``credit_avail`` (the design's value is compared every cycle); the router bench
  checks the router's output credit counters only through delivery; in the gated router runs
  the gate closed only about 48 cycles of 30,000; ``busy_o`` is checked only in the two busy
  tests. The NI flit port with the link layer on is tested only inside the network bench
  (``network_traffic_hub_retry``, ``network_perf_edge_retry``) and the edge top-level tests;
  the network bench reads the credits from the cumulative counts (flits sent again from the
  replay buffer are not counted as sent), has flit injections with the link layer on
  (``+NET_INJ_PER``, above) but no control-wire injection, and does not decode the backward
  word's check bits (a bad word shows as a ``LinkErrBwd`` event, which fails it). The router, error-injection router and NI flit port
  benches (link agents of the VC and credit layer) run the edge fabric with the link layer off
  (``ori_tb_cfg_pkg::vc_layer_cfg``), as do the network bench's configurations 0 and 1 (so
  ``network_perf_edge``, ``network_traffic_edge_*``, ``network_gating_edge`` and
  ``rel_inject_net_edge`` test the edge fabric without the link layer); the shipped edge
  fabric's link layer is tested on a router by ``link_router_*``, in the network by
  ``network_perf_edge_retry`` (clock gates not enabled) and at the top level. The link
  layer's clock-gate wake-up (``wake_o``) is checked only through the router's assertion
  ``BusyCovered`` (which it made pass in ``network_perf_edge_retry``), the NI gate's
  ``BusyCovered`` and the gated router runs ``link_router_retry_gating_*``; the link-pair
  bench does not check ``wake_o`` itself, and no network run with the link layer enables the
  routers' clock gates.
- The change that put the link layer on the edge fabric (and its clock-gate wake-up, the
  unit benches' link-off configuration, the driver's link-layer API) was tested with these
  tests only, each passing unless said: ``network_perf_edge_retry`` (17 cycles, 14.20, 0.595),
  ``network_perf_edge`` (17, 14.20, 0.597), ``network_traffic_hub_retry``,
  ``link_router_retry_gating_edge_r5``, ``link_router_retry_gating_hub_r5``,
  ``link_router_retry_gating_late_edge_r5``, ``link_retry_busy_edge``,
  ``router_perf_gating_edge_r5``, ``ni_inject_edge``, ``rel_inject_router_edge_r5``,
  ``e2e_random_edge``, ``mi_net_random_edge``, ``si_directed_edge``, ``regs_global`` (after its expected CFG_EP
  gained the link bit), ``regs_chain_n16``, ``top_perf_edge`` (100.0 % / 100.0 %, 47 / 51
  cycles), ``top_random_edge``, ``top_gating_edge``, ``top_err_single_edge``,
  ``top_counters_edge``, and ``top_err_soak_edge``, ``top_err_payload_edge`` and
  ``top_err_header_edge`` (failing, "Failing tests"), with
  ``make sw``, ``make lint-verilator-0`` and ``make lint-slang-0``. The rest of the suite
  (the other router, NI, network, reliability, counter, MI and SI tests, the other edge and
  every hub top-level test, ``top_random_edge_yx`` and ``top_random_edge_macro`` on the YX
  configuration), ``make elab``, ``make formal``, ``make mutants`` and ``make coverage`` were
  not rerun after it.
- ``dv/run_test.sh`` writes every test's results and simulator builds under ``build/``
  whatever ``BUILD`` the Makefile was given, so ``make test BUILD=<other>`` reports every
  test failed (it reads ``<other>/tests``) and two concurrent ``make test`` runs in one
  worktree remove each other's builds and results at their start.
- The top-level error scoreboard attributes error responses to injections by a matching: it
  checks that some one-to-one attribution exists (each response to an uncorrectable injection
  made before it on a link of its pair's paths in its VC), not which injection caused which
  response, so two faults that swap their effects on two transactions of compatible pairs go
  unseen. An overflow record without a capture is accepted where the node's previous record
  held a capture that the service released (the event that set overflow is not identified).
- ``top_irq_group_hub`` starts a new injection sequence per phase, so the reuse gap of a link
  does not carry over from one phase to the next; by reasoning this is harmless (each phase
  drains all traffic before the next arms), not by a test. Its earlier listing as failing also
  named a run that reached the runner's time limit and an error count (router 4, port 4)
  below the model's; neither was reproduced here (seed 1 and seeds 101 to 104 run; seed 1
  took 57 s of wall time).
- ``make seeds`` (reset levels in every bench) ran on part of its list: 20 of 20 further seeds
  passed for ``cdc_apb_100_500``, ``cdc_fifo_400_500``, ``fifo_random``,
  ``network_traffic_hub``, ``router_random_edge_r0``, ``router_random_edge_r5``,
  ``router_random_hub_r0``, ``rr_arb_random`` and, after a bench fix, ``credit_counter_random``;
  10 of 20 run and passed for ``router_random_edgeyx_r6``; ``cdc_axi_mi`` failed 11 of 20 on
  the AW depth; after the bench fix (its drain waits for the W bursts and AWs its manager
  owes) ``cdc_axi_mi``, ``cdc_axi_si`` and ``cdc_quiesce_mi_rerequest`` passed seeds 101 to
  120, run one by one on the test's simulator, not through ``make seeds``;
  ``cdc_quiesce_mi_mixed`` fails seed 110 (of 101 to 110 run) on its cover of a fence lift
  checked at the release of a reset the pin request fell in (about one round in 15 draws that
  case, so 30 rounds miss it about one run in eight; the same before the bench fix);
  ``top_hub`` on seed 101 did not end within 1,800 s of wall time on a
  loaded machine (a hang or the load: undecided). The other random tests, the edge top-level
  ones among them, were not run on further seeds, and the first-edge assertion failures that
  led to the reset change were not reproduced before it.
- The cells' own concurrent assertions are not part of the formal proofs (Yosys reads them
  with ``SYNTHESIS`` defined); the harnesses restate the properties.
- CI time: the budget of 100 CPU-minutes (75 minutes of wall time on two CPUs) is missed.
  The last ``.ci/run`` in a fresh clone on this 8-core machine with an empty HOME took 45 min
  12 s wall and about 331 CPU-minutes (test 16,672 CPU-s with 71 simulator builds, mutants
  2,345, elab 350, lint 339, formal 140, coverage 14; "Missed targets"); the run before it,
  38 min 36 s and about 285 CPU-minutes (test with coverage 2,304 s wall, 14,940 CPU-s, 191
  tests in 70 simulator builds; mutants 1,419; formal 146; elab 302; lint 302; coverage
  report 12). It was not measured on two CPUs. Measured changes: Verilator's run-time library compiled once per set
  of options (a small build from 34.9 to 12.7 CPU-s), one simulator for the status-chain and
  macro tests with the top-level tests and for the two MI network benches, endpoint clocks in
  one shared phase except in the tests where the crossings are the point (``top_hub`` from
  31.3 to 13.4 CPU-s), the AXI checker's per-ID tables evaluated into flops, the sensor-hub
  top-level builds' units kept out of inlining (build 522 to 212 CPU-s, but ``top_hub``'s
  simulation 13.4 to 21.7 CPU-s; not kept on the edge, where the compile fell only 1,054 to
  1,028 CPU-s). The budget is lost in the builds (the network, end-to-end and edge top-level
  builds take 500 to 1,200 CPU-s each with coverage) and in the tests added here (about 40,
  with their own builds). Since that run the simulators are built with Clang 14 and their
  generated files concatenated into 16 (``dv/run_test.sh``; figures in the integration
  guide, CI run time): the largest generated files of the network and top-level builds
  compile two to five times faster than with GCC 12, but most files gain less, and the
  top-level environment's test classes (coroutines) compile about 1.7 times slower. Measured
  on whole builds: the edge top-level build 1,022 CPU-s (the last CI run's, with GCC: 1,000
  to 1,200), a sample of the edge network bench's files 19 % less, a sample of the sensor-hub
  top-level build's files 11 % more; the simulation of the edge network bench 3 % slower.
  The compiler is not chosen per file or per build. The last ``.ci/run`` (above) ran with it. Not kept, measured: everything at ``-O0`` (the edge network bench simulated more
  than three times slower), ``--x-assign fast`` (under 1 % less code), the control file of
  units kept out of inlining on the sensor-hub network bench (435 instead of 120 generated
  files; with GCC 502 instead of 294 CPU-s of user time, under a higher load). Not measured: ``-j`` and output splitting. The largest sampled
  assertion inputs (copies per cycle) are in ``ori_err_log_inj`` (the injection arm, about
  15.6 kbits), ``ori_router`` (the link valids), ``ori_link_tx``, ``ori_cnt_acc``
  (``$stable``/``$past`` of the counters), ``ori_ni_inject``, ``ori_ni_flit_port`` and
  ``ori_ni_mi_tags``; they are not reduced. The test time limit is 900 s of wall time per
  test, which a loaded machine can reach.
