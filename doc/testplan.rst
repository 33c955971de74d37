Test plan
=========

Every test runs under ``make test`` (``dv/run_test.sh``), self-checking, on a fixed seed, with
assertions on and a random initial state. Expected values come from the C++ reference model
(``dv/model``) or from an independent implementation in the testbench written from the
specification (the NumPy SECDED matrix, the testbench SECDED encoder), never from the design.
Each section lists its tests, the requirement or specification item each checks, and what it
does not check. What is not tested yet is listed at the end and in the known-issues list.


Requirements and their tests
----------------------------

Each requirement of the customer's requirements (core items, targets, proof corner cases) and
the tests that check it; the sections below give what each test checks and what it does not.

.. list-table::
   :header-rows: 1

   * - requirement
     - tests
     - not tested yet
   * - 1 flit and link layer, SECDED, credit flow control
     - ``secded_vectors``, ``credit_counter_random``, ``formal_sva_credit_counter``, every
       ``router_*`` and ``network_*`` test (credit probes)
     - errors on valid and credit wires (not covered by the design)
   * - 2 router input unit, VC state, head locks, tail releases
     - ``router_random_*``, ``router_errors_*``
     - a good head inside a packet (three-bit errors)
   * - 3 route computation: XY, YX, table-driven up-down with parity
     - ``router_random_edge_*``, ``router_random_edgeyx_r6``, ``router_random_hub_*``,
       ``router_errors_hub_r5``, ``network_traffic_*``, ``top_hub`` (driver-loaded tables)
     - non-default tables under random traffic
   * - 4, 5 VC and switch allocators
     - ``router_random_*``, ``rr_arb_random``, ``formal_sva_rr_arb*``, ``make formal``
     - arbiter fairness at router level
   * - 6 crossbar, output unit, zero-bubble credits
     - ``router_random_*`` (1 flit per cycle per VC), ``credit_counter_random``
     -
   * - 7 packer and unpacker
     - ``mi_*``, ``si_*``, ``e2e_*``, ``mi_stream_edge`` (1 flit per cycle)
     - data wider than one flit per beat
   * - 8 manager interface
     - ``mi_*``, ``mi_net_*``, ``mi_region_edge``, ``mi_timeout_*``, ``mi_lost_rsp_*``,
       ``mi_split_r_*``, ``mi_wlast_edge``, ``mi_rready_edge``, ``mi_net_rready_edge``,
       ``mi_stray_edge``, ``e2e_*``, ``top_ordering_edge``
     - a poisoned R head through the network
   * - 9 subordinate interface
     - ``si_*``, ``si_pairing_*``, ``si_order_full_*``, ``si_wfull_edge``, ``si_fence_edge``,
       ``si_ctrl_events``, ``e2e_*``
     -
   * - 10 clock-domain crossing
     - ``cdc_*``, ``formal_sva_cdc_fifo*``, ``make formal``, ``top_*`` (real clocks)
     - metastability
   * - 11 AXI4-Lite variants
     - ``mi_lite_*``, ``si_lite_edge``, ``e2e_lite_edge``, ``e2e_random_hub``, ``top_hub``
     - SI-Lite exclusive writes against an erroring subordinate
   * - 12 reliability: correction, poison, discard, timeout, first-error capture
     - ``router_errors_*``, ``ni_eject_errors_*``, ``ni_link_rx_*``, ``mi_timeout_*``,
       ``mi_lost_rsp_*``, ``mi_split_r_*``, ``mi_timeout_off_edge``, ``si_pairing_*``,
       ``si_fence_edge``, ``e2e_timeout_edge``, ``e2e_fence_edge``, ``rel_*``; at the top
       level through the driver: ``top_err_single_*``, ``top_err_payload_*``,
       ``top_err_header_*``, ``top_timeout_*``, ``top_err_soak_*``
     - the syndrome of a corrected error (corrected errors are counted, not captured)
   * - 13 register block, status chain, interrupts, error injection
     - ``regs_*``, ``rel_log_*``, ``rel_inject_*``; interrupt service and injection through
       the driver at the top level: ``top_err_*``, ``top_timeout_*``, ``top_route_parity_*``
     -
   * - 14 performance counters, quiesce, clock gates, scan
     - ``router_perf_*``, ``router_perf_gating_*``, ``network_gating_*``, ``cnt_*``,
       ``mi_quiesce_edge``, ``si_quiesce_edge``, ``cdc_quiesce_*``, ``cdc_rst_sync``,
       ``regs_chain_top_*``; at the top level through the driver: ``top_counters_*``,
       ``top_quiesce_*``, ``top_gating_*``, ``top_scan_*``
     - counter saturation of the one-increment counters (2^32 events); scan shifting
   * - zero-load latency, load latency, saturation throughput
     - ``network_perf_edge``; with the link layer on: ``network_perf_edge_retry``
     -
   * - torus with dateline VCs (architecture, "Torus with dateline VCs"): routes and VC step,
       dependency graph, latency and saturation targets, saturation under the watchdog,
       traffic across both datelines
     - ``make model`` (torus part), ``router_route_torus``, ``network_perf_torus``,
       ``network_saturate_torus_s1`` to ``_s3``, ``network_dateline_torus``
     - the torus with the link layer on (network bench configuration 6); the torus at the top
       level through the driver; the sub-VC of each flit link by link
   * - streaming utilization >= 90 %
     - ``top_perf_edge``
     -
   * - reference placement (managers 0 and 1, subordinates 15 and 8)
     - ``top_ref_placement``
     -
   * - corner: uncorrectable header while the previous packet is still leaving
     - ``router_errors_*``, ``ni_eject_errors_*``, ``top_err_header_*`` (B)
     -
   * - corner: a timeout in the cycle its late response arrives
     - ``mi_timeout_edge``, ``mi_timeout_hub``, ``top_timeout_*`` (within one cycle)
     -
   * - corner: W overtaking AW across VCs
     - ``si_random_*`` (``si_w_ahead_of_aw``), ``e2e_*`` (``e2e_w_ahead_of_aw``),
       ``top_ordering_edge``, ``top_w_overtake_*`` (observed at the SI)
     -
   * - corner: saturating all-to-all traffic on the hybrid under a watchdog
     - ``network_saturate_hub``, ``top_saturate_hub`` (AXI, whole ``ori_noc_hub``)
     -
   * - corner: quiesce of an endpoint with bursts in flight
     - ``mi_quiesce_edge``, ``si_quiesce_edge`` (unit level), ``cdc_quiesce_*`` (clock
       crossing), ``top_quiesce_*`` (top level)
     -
   * - reset under traffic, random initial state
     - ``router_random_*``, ``ni_inject_*``, ``mi_reset_edge``, ``mi_net_reset_edge``,
       ``si_reset_edge``, ``cdc_*``, ``top_reset_edge``; every test starts from a random state
     - an endpoint reset with its own transactions in flight
   * - second ring: link-level retry with sequence numbers and replay buffers (architecture,
       "Link layer with retry"; link document)
     - ``link_retry_*`` (one link pair, both flit widths), ``link_router_retry_*`` (a router
       with the link layer on every port), ``formal_sva_link_receiver``, ``make formal``
       (``link_sender``, ``link_receiver``); the network with errors:
       ``network_perf_edge_retry_err``; link errors at the top level through the driver:
       ``top_link_soak_edge``, ``top_link_stuck_edge``, ``top_link_regs_edge``; errors that
       enter the link (link document, section of that name): ``link_retry_prelink_*``,
       ``top_err_prelink_edge``, and ``top_err_header_edge``, ``top_err_payload_edge`` at the
       injection site before the replay buffer
     - the NI flit port bench with ``link_retry = 1``; errors of four or more bits in one
       codeword; a forward path stuck in every cycle at the top level

Torus with dateline VCs
-----------------------

Requirement: architecture, "Torus with dateline VCs"; router specification, "Torus route
computation"; the edge-compute torus (``ori_cfg_pkg::EdgeTorusCfg``, 4x4, XY, two VCs per
class). Reference: the C++ model's torus (model document, configurations 4 and 5: wraparound
neighbours, minimal dimension order per dimension with ties to the positive direction, the
dateline sub-VC step) and its channel dependency graph over (link, physical VC). The network
bench runs the torus as its configuration 7 (the link layer off, as the mesh's
``network_perf_edge`` on configuration 0) with the model's configuration 4; configuration 6
(with the link layer, as shipped) has no test of its own here.

``make model`` (model self test, torus part)
  Checks: routes, path lengths and VC steps of the 4x4 torus worked out by hand; on tori of 3
  to 6 by 3 to 5, XY and YX, every path minimal per dimension, each dateline crossed at most
  once, the sub-VC of every hop as the VC step gives it; the dependency graph of every model
  configuration (edge XY, edge YX, hub up-down, test ring, torus XY and YX) acyclic; a torus
  without datelines (a model configuration of the self test, not an RTL switch) reported as
  cyclic from four routers per dimension up, acyclic at 3x3 (one hop per dimension).
  Not checked: the RTL's VC step against the graph (the graph is the model's; the RTL's step is
  compared with the model's by ``router_route_torus``).

``router_route_torus``
  Bench ``dv/tb/route`` (top ``tb``): ``ori_router_route`` of the edge-compute torus and of the
  same torus with YX order, one instance per input port, the coordinate straps driven by the
  bench. Checks: for every router position, input port and destination value the one-hot port
  or the route error against ``ori_model_route`` (configurations 4 and 5); for every such route
  and every input physical VC, ``ori_pkg::out_vc`` (from which the input unit builds its
  output-VC table) against the model's sub-VC step and the kept class.
  Result: passes, 14,848 checks; build 70 CPU-s, run under 1 s. Two deliberate test bugs,
  each applied to a copy of ``ori_pkg`` outside the repository and never to the product: ties
  to the negative direction (``2 * dp < k``), and the sub-VC kept on a turn; the bench fails on
  both (route errors from router 0 to 2, VC errors from the first position on).
  Not checked: the input unit's output-VC table itself and the VC allocation by output VC
  (covered end to end only, by the network tests below); the route unit on a torus other than
  4x4.

``network_perf_torus``
  Requirement: zero-load head-flit latency at most 2 cycles per router plus 4 over the longest
  minimal path (14 cycles on 4x4); average latency of uniform random 4-flit packets at 0.1
  flits/node/cycle within 25 percent of zero-load; accepted load before three times zero-load
  at least 1.5 times the mesh's, in the same make test run as ``network_perf_edge``.
  Checks: the perf test of ``network_perf_edge`` on the torus (every pair against the model's
  budget on the torus path; the sweep goes up to 1.0 flits/node/cycle on both fabrics), with
  ``RESULT`` lines prefixed ``torus_`` and ``RESULT torus_zero_load_latency_farthest`` (the
  pair of the longest model path); the ratio to the mesh's saturation figure is checked by
  ``make test`` (``dv/tb/network/ori_net_perf_ratio.sh``, ``RESULT torus_saturation_ratio``),
  which fails when either run's line is missing. Every packet is checked by the scoreboard.
  Not checked: the ratio when the test runs alone through ``dv/run_test.sh`` (it
  then needs the mesh's run log beside it); the torus with the link layer (configuration 6).
  Figures of ``network_perf_torus`` and ``network_perf_edge`` (``bash dv/run_test.sh``, one
  after the other on the same commit, the ratio by ``dv/tb/network/ori_net_perf_ratio.sh`` on
  their run logs, as ``make test`` does; a full ``make test`` run was not made): torus
  farthest pair (0 to 10, 5 routers) 13 cycles, target 14, met; corner to corner 9 cycles
  (budget 10); every one of the 240 pairs within its budget; zero-load reference 12.25 cycles,
  0.1 flits/node/cycle 12.94 cycles, target 15.31, met; saturation 0.656 flits/node/cycle
  (knee between offered 0.6500 and 0.6562) against the mesh's 0.608 (knee between 0.6063 and
  0.6125), ratio 1.08, target 1.5, NOT MET: ``make test`` fails on it. Both fabrics knee far
  below the channel limit of uniform random traffic on 4x4 (the mesh's bisection allows about
  1 flit/node/cycle, the torus's twice that, both capped by injection at 1), so the knee is
  set by the routers and not by the links, and the torus's extra links add little; the second
  VC of a class is the dateline VC and adds no buffering that a packet can choose. Not
  analysed further. CPU: torus build 916 s, run 97 s; mesh build 483 s, run 52 s.

``network_saturate_torus_s1``, ``network_saturate_torus_s2``, ``network_saturate_torus_s3``
  Requirement: saturating all-to-all traffic on the torus under the forward-progress watchdog.
  Checks: those of ``network_saturate_hub`` on the torus, seeds 11, 23 and 37, one build.
  Result (``bash dv/run_test.sh``, reusing the build of ``network_perf_torus``): all three
  pass, no watchdog, 55,764, 55,233 and 55,519 packets checked; 0.697, 0.690 and 0.693
  flits/node/cycle delivered (for information); runs 95 to 96 CPU-s each.
  Not checked: deadlock freedom in general (three seeds and one workload; the routing
  function's freedom from deadlock is the model's dependency-graph check).

``network_dateline_torus``
  Requirement: every router sends across both datelines at once. Bench ``+NET_TEST=dateline``.
  Checks: each source streams 4-flit packets on all three classes to the destination whose
  model path crosses both datelines (longest such path), or where none does (on 4x4 the
  routers at x = 1 or y = 1) the one crossing the most; 4,000 cycles, sinks ready for the
  first half and 50 percent in the second; watchdog, scoreboard, drain, quiescence and the
  credit probe; fails when no source crosses both.
  Result: passes; 9 of the 16 routers cross both datelines (x and y in 0, 2, 3), the other 7
  one or none; 5,010 packets sent, 10,866 checked with the credit probe's; run 67 CPU-s.
  Not checked: the sub-VC a flit travels on, link by link (only delivery, order and the per-VC
  credit balances at the endpoints).

Router
------

Bench ``dv/tb/router`` (top ``tb``, parameters ``CfgIdx`` and ``RouterId``): one ``ori_router``
with a link driver on every input port (credits start at ``Cfg.vc_depth``), a link receiver on
every output port (a VC buffer of ``Cfg.ni_depth`` on Local, ``Cfg.vc_depth`` elsewhere,
returning credits after a random delay), an error-event monitor and the node register port.
Link agents: ``dv/agents/link``; flit and SECDED helpers written from the flit document:
``dv/common/ori_tb_flit_pkg.sv``. Expected output ports come from ``ori_model_route`` over DPI;
expected codewords, syndromes and rebuilt headers from the bench's own SECDED code. Latency is
counted from the cycle a flit is visible on the input link to the cycle it is visible on the
output link (which the next router sees): 2 per the router specification, "Pipeline".

``router_random_edge_r5``, ``router_random_edge_r0``, ``router_random_edgeyx_r6``, ``router_random_hub_r0``, ``router_random_hub_r4``, ``router_random_hub_r5``
  Requirement: router input unit, route computation (XY, YX, up-down from the reset-default
  tables), VC and switch allocation, crossbar and output unit, credit flow control, 2-cycle
  routers; router specification "Pipeline", "Route computation", "Allocation", "Credits and
  flow control", "Reset". Configurations: edge XY router 5 (all ports) and router 0 (corner,
  pruned ports), edge YX router 6, hub routers 0 (no Local port), 4 (bridge) and 5.
  Checks: zero load, one 3-flit packet per present input port and VC, every flit exactly 2
  cycles (``RESULT router_zero_load_latency_*``); one VC streaming 64 flits without
  backpressure at 1 flit/cycle (``RESULT router_vc_stream_*``); random packets of 1 to 8 flits
  to random destinations on every present input and VC with random injection gaps and random
  backpressure on every output: no flit lost, duplicated, reordered within its input VC or
  corrupted, packets contiguous on each output VC, header VC equal to the link VC, a packet the
  model drops (route -1) never appears and raises ErrRoute with its VC, SrcID and DestID;
  credits conserved at quiescence (every driver counter back at depth, every receiver credit
  returned, no credit beyond depth, no flit without credit); reset asserted for 4 cycles under
  traffic, then traffic resumed and checked from fresh state; a saturating phase with long
  backpressure; absent ports drive nothing; random initial state from the runner.
  Not checked: fairness of the round-robin arbiters and the speculative switch-allocation
  priority (only their outcome: ordering and progress); latency under load against a figure;
  up-down tables other than the reset defaults (the tables are reprogrammed only in
  ``router_errors_hub_r5``).

``router_errors_edge_r5``, ``router_errors_hub_r5``
  Requirement: reliability unit items on single-bit correction, poison and uncorrectable
  headers, the requirements' corner case "an uncorrectable header while the same input's
  previous packet is still leaving", route-table parity; router specification "Errors" and
  "Node registers".
  Checks: a single-bit error on every header codeword bit (data and check bits) and on sampled
  payload bits (all payload check bits among them) is corrected, the flit leaves intact, and
  ErrHdrCorr / ErrPlCorr is reported with the VC, the bench decoder's syndrome, SrcID and
  DestID; an uncorrectable header on a head flit while the previous packet of that input VC
  waits behind a slow output: the previous packet leaves intact, the bad packet is drained to
  its tail, the next packet leaves; an uncorrectable single-flit packet: draining stops at the
  next good head; an uncorrectable header in the middle of a packet: the flit leaves as a tail
  with the rebuilt header ``{head 0, tail 1, poison 1, vc, dst, src}`` and the payload as
  received, the rest is discarded; a body flit without a head (ErrHdrUncorr, syndrome zero); a
  header VC that disagrees with the link valid (ErrVcMismatch); an uncorrectable payload: poison
  set once, header re-encoded, payload as received, ErrPlUncorr once; an already poisoned flit
  with an uncorrectable payload leaves as received with no event; every case drained with all
  credits returned. Node registers: unmapped address and, on the dimension-order router, table
  addresses answer err with the one-cycle ack; on the hub: read-back of every reset-default
  entry against ``ori_model_table_entry`` (``{valid, port}``, stored parity, no parity error),
  a destination beyond the router count answers err, a write with ``wdata[8]`` set reads back
  inverted parity and the parity-error flag and makes the next packet ErrRoute and discarded to
  its tail, an invalid entry gives ErrRoute, the restored entry routes again.
  Not checked: the one-cycle allocation delay of a flit whose header was corrected (its latency
  is not measured); two errors in different ports in the same cycle; a good head arriving
  ``InPacket`` (not handled in this release, known-issues list); soft errors on valid and credit
  wires (out of scope of this release).

``router_perf_edge_r5``, ``router_perf_edge_r0``, ``router_perf_hub_r4``
  Requirement: item 14, per-port performance events (router specification, "Performance
  events"). Bench ``+test=perf``; the bench connects ``perf_o``, ``gated_o`` and the clock-gate
  inputs to its control interface. ``ori_router_wire_log`` records every link, credit and event
  bit in every cycle and evaluates the specification's definitions on the wires alone: a flit on
  output ``p`` in cycle ``d`` was granted in ``d - 2`` and is a ``flit`` event in ``d - 1``; the
  credit counter of output VC ``(p, v)`` is its depth minus the grants before the cycle plus
  the credits that arrived before it; the front flit of an input VC is its oldest flit that has
  arrived and has not been granted; ``stall`` = a front flit routed to ``p`` (a body flit, or a
  head whose output VC no other packet holds) with that counter at zero and no credit arriving;
  ``busy`` = ``flit`` or ``stall`` or an output VC held (from the cycle after the head's VC
  allocation up to the tail's grant). A VC allocation that is not followed by the head's switch
  grant in the same cycle is not visible on the wires: such busy cycles are accepted only
  between the head reaching the front of its input VC and its switch grant, and counted in
  the log. Checks in every cycle of every phase, per present output port: ``busy``, ``flit``
  and ``stall`` equal the definitions; over each phase ``flit <= busy <= cycles``, ``stall <=
  busy`` and the flits of each port equal the flits the reference model routes there
  (``ori_model_route``). Phases: a lone 5-flit packet from every present input to every output
  it reaches (busy = flit = 5, stall = 0 on its output, every event zero elsewhere); per output
  a 16-flit packet against a receiver that holds each flit 12 cycles (at least one stall
  cycle; ``RESULT router_credit_stall_*`` prints the count: 18 on the edge router, as worked
  out by hand from the 6-flit buffer and the receiver's delay); two inputs on one output VC
  under backpressure (the second head waits for VC allocation, no stall) and three VCs of one
  output without credits (one stall per cycle); random packets of 1 to 8 flits on every input and VC with random backpressure, then
  a saturating phase. Every phase ends with the scoreboard's drain and credit check.
  Not checked: events of flits that the router discards (route errors, header errors: the
  error case of the definition is not exercised); ``perf_o`` of absent ports beyond the
  router's own assertion; the counter node (``cnt_*`` tests, ``top_counters_*``).

``router_perf_gating_edge_r5``, ``router_perf_gating_hub_r4``
  Requirement: item 14, clock-gate enables on idle routers; router specification, "Clock
  gating" (wake-up costs no cycle, ``GateHoldCycles`` = 4, always on while ``clkgate_en_i`` is
  0 or a scan input is 1). Bench ``+test=gating``, with the wire log of ``router_perf_*`` and a
  probe counting the rising edges of the router's gated clock. Checks in every cycle:
  ``gated_o`` equals the definition evaluated on the wires (``clkgate_en_i`` and no scan
  input, and no active cycle in the cycle and the four before it, a cycle being active when a
  flit or credit is on any link of the router or a packet is between its head's arrival and
  its tail's departure), and the gated clock misses the edge that ends a cycle exactly when
  ``gated_o`` was set in it; the performance events as in ``router_perf_*``. Phases: gating
  off, one 3-flit packet per present input and VC (no gated cycle; latency 2); gating on, the
  same packets, each sent once the gate is closed: latency equal to that with gating off (2,
  ``RESULT router_zero_load_latency_gated_*``); four bursts of random traffic with random
  backpressure and idle gaps (scoreboard, gated cycles counted); ``scan_mode_i`` and then
  ``scan_en_i`` high with gating enabled, idle and zero-load packets (no gated cycle, latency
  2); ``clkgate_en_i`` cleared while the gate is closed (open at the next edge) and set again.
  The definition check was run once against a deliberately wrong hold of 3 cycles in the
  test (not in the repository) and failed, so the check sees a one-cycle difference.
  Not checked: a node register access or an armed injection as wake-up terms (the bench
  makes no node access in these tests); the gate's latch timing (behavioural model).

``router_gating_stall_edge_r5``
  Requirement: item 14; router specification, "Clock gating" (the gate stays open while a VC
  buffer is occupied, an output VC is held or an input VC is in ``Active``). Added for a
  surviving mutant of ``make mutants`` (section "Mutants"). Bench ``+test=gating_stall``.
  Checks: gating on; four bursts of random traffic into receivers that hold every flit 12 to 40
  cycles, so that packets wait for credits with no flit or credit on any link, separated by
  idle gaps; the gate against its definition in every cycle, the scoreboard and the
  performance events as in ``router_perf_gating_*``; at least one gated cycle.
  Not checked: as ``router_perf_gating_*``.

NI flit port and arrival checker
--------------------------------

Bench ``dv/tb/ni/tb_ni_flit_port.sv`` (top ``tb``, parameters ``CfgSel`` and ``NodeId``,
plusarg ``+ni_test=inject|eject|errors``): one ``ori_ni_flit_port`` with the NI agent
(``dv/agents/ni``: packet source on the injection channels, sink with random ``ej_ready_i``)
and the link agent (``dv/agents/link``: a receiver on ``out_fwd_o`` with a VC buffer of
``Cfg.vc_depth`` that returns credits after a random delay, a driver on ``in_fwd_i`` whose
counters start at ``Cfg.ni_depth``). Bench ``dv/tb/ni/tb_ni_link_rx.sv`` (parameters
``CfgSel``, ``NodeId``, ``CheckDst``): one ``ori_link_rx`` driven by the link driver. Expected
values: encoded flits, syndromes and rebuilt headers from the bench's own SECDED code
(``dv/common/ori_tb_flit_pkg.sv``); arrival decisions and events from a reference of the
router specification's "Errors" rules and the NI flit port's dst check, written in the bench
(``dv/tb/ni/ori_ni_arrival_model.svh``). Edge tests use node 5, hub tests node 6. Latency is
counted from the handshake cycle (``inj_valid_i && inj_ready_o``) to the cycle the flit is on
``out_fwd_o``, and from the cycle a flit is on ``in_fwd_i`` to the first cycle it is offered on
``ej_valid_o``, as the NI flit port specification states them.

``ni_inject_edge``, ``ni_inject_hub``
  Requirement: flit and link layer (SECDED on header and payload, per-VC credit flow control
  over a registered link), channel-to-VC mapping; NI flit port specification "Injection".
  Checks, every cycle: ``out_fwd_o`` valid one-hot0 (at most one flit per cycle); each flit is
  bit for bit the bench's encoding of header ``{head, tail, poison 0, vc = class, dst, src =
  NodeId}`` and payload of the oldest flit accepted on that class (order within a class,
  valid bit = class); no flit on a VC without a credit (counter from ``Cfg.vc_depth``, a
  returned credit usable in its cycle); ``inj_ready_o[c]`` exactly while the two-entry class
  queue (flits accepted and not yet on the link) is not full. Phases: zero load, single packets
  of 1 to 4 flits on each class, every flit exactly 2 cycles (the class queue is a register
  stage, no bypass; ``RESULT ni_inject_latency_*``, target 2 from the NI flit port
  specification); no flit earlier than 2 cycles after its handshake at any load; one class and then three classes streaming 16-flit
  packets with credits returned in the next cycle, 1 flit per cycle on the link (``RESULT
  ni_inject_throughput_1vc_*``, ``..._3vc_*``, target 1.0); 3,000 random packets of 1 to
  8 flits on the three classes, random gaps between packets, credit delays of 0 to 6 and 0 to 20
  cycles (classes wait for credits, ``inj_ready_o`` goes low); reset for 3 cycles under traffic,
  ``out_fwd_o`` idle in reset, traffic resumed from fresh state; at the end every credit home.
  Not checked: the round-robin order among classes (only ordering within a class, throughput
  and progress); a packer that drops ``inj_valid_i`` inside a packet (the source presents a
  packet's flits back to back); the poison input bit at 1 (the source drives 0).

``ni_eject_edge``, ``ni_eject_hub``
  Requirement: per-VC credit flow control, ejection buffer, 1-cycle ejection; NI flit port
  specification "Ejection".
  Checks, every cycle: ``ej_valid_o[c]`` exactly while a flit of VC ``c`` that arrived in an
  earlier cycle is waiting (a flit arriving in cycle t is offered in t+1; order per VC);
  ``ej_flit_o`` ``{head, tail, poison, node = src, payload}`` of every flit taken; no header or
  payload event; no credit on ``in_bwd_o`` before its flit was taken (cumulative count per VC),
  every credit home at the end, no credit beyond depth. Phases: zero load (``RESULT
  ni_eject_latency_*``, target 1); one VC streaming 16 packets of 8 flits with the sink always
  ready (``RESULT ni_eject_throughput_*``, target 1.0); 2,000 random packets of 1 to 8 flits
  on the three VCs with random idle cycles on the link and ``ej_ready_i`` high 30 to 100 percent
  of the cycles per class (buffers fill to ``Cfg.ni_depth``); reset for 3 cycles under traffic.
  Not checked: the exact cycle of each credit (only that none is early and none is lost).

``ni_eject_errors_edge``, ``ni_eject_errors_hub``
  Requirement: reliability unit (single-bit errors corrected in place and reported,
  uncorrectable payload poisons the packet, uncorrectable header discarded at that input
  draining exactly to its tail), the requirements' corner case "an uncorrectable header while
  the same input's previous packet is still leaving"; router specification "Errors" applied at
  the ejection port, plus the NI flit port's dst check.
  Checks: those of ``ni_eject_*`` against the reference arrival model, plus ``hdr_err_o`` in
  the arrival cycle (kind, VC from the link valid, syndrome, SrcID and DestID as received,
  corrected where correctable, from the arrival registers for a rebuilt tail; none in other
  cycles) and each expected ``pl_err_o`` event exactly once, between arrival and the cycle after
  the take, none other. Directed scenarios, each with its own count: single-bit header and
  payload errors on heads, bodies, tails and a single-flit packet (corrected, ErrHdrCorr /
  ErrPlCorr); an uncorrectable head at ExpectHead (5 flits discarded, the next packet
  delivered); an uncorrectable single-flit packet (the drain stops at the next good head); an
  uncorrectable header in the middle of a packet (poisoned tail with the rebuilt header
  delivered, the rest drained); an uncorrectable payload while the flit waits 30 cycles in the
  buffer (poison set, ErrPlUncorr once); an already poisoned packet with an uncorrectable
  payload (no event, poison delivered); VC mismatch on a head and in the middle of a packet; a
  good head for another node, multi-flit and single-flit (ErrRoute, packet discarded); body
  flits without their head (ErrHdrUncorr with syndrome zero, drained to the tail); an
  uncorrectable head while the previous packet of that VC waits in the buffer (it leaves
  intact). Then 2,000 random packets with a flit error in 15 percent of the flits and a
  packet-level case (poisoned, another node, no head) in 10 percent of the packets, random
  backpressure, reset under traffic. Every event kind of the ejection port must occur.
  Not checked: a header event and a route event in the same cycle (a corrected head for
  another node); a corrected header whose ``vc`` disagrees with the link valid (the
  specification does not order these two); a good head arriving ``InPacket`` (not handled in
  this release, known-issues list); errors of three or more bits.

``ni_link_rx_edge_dst``, ``ni_link_rx_hub_nodst``
  Requirement: router specification "Errors" (header check, arrival state machine, rebuilt
  tail) for the arrival checker shared by router inputs (``CheckDst`` 0, hub) and the NI
  ejection port (``CheckDst`` 1, edge).
  Checks, every cycle, against the reference arrival model: ``acc_valid_o`` and ``disc_o``
  (one-hot0 on the link VC), ``acc_flit_o`` (corrected header, or the rebuilt poisoned tail
  re-encoded, payload as received), ``acc_clean_o`` of an accepted flit, ``hdr_err_o``; nothing
  without a flit. A directed sequence takes every transition of the state machine once; then
  3,000 random packets with 20 percent flit errors and 15 percent packet-level cases,
  interleaved on three VCs, with reset twice under traffic (in packets and drains); with
  ``CheckDst`` 0 a packet for another node is accepted.
  Not checked: as for ``ni_eject_errors_*``; the arrival registers' contents other than through
  the rebuilt tail.

Common cells and SECDED code
----------------------------

Benches ``dv/tests/<test>/tb.sv`` (top ``tb``) with their classes in ``dv/tb/common``: one
interface and one checker class per cell (stimulus, reference model, checks and cover counters),
several parameterizations of the cell in one bench, inputs driven after the falling clock edge
and outputs compared before the rising edge. Each bench ends with ``TEST PASSED`` only when its
checkers found no mismatch, every cover counter was hit and no ``$error`` or failed assertion
(from the design's concurrent assertions) occurred in the simulation
(``dv/tb/common/ori_tb_error_count.cpp``). The test lists pass ``-Werror-USERFATAL`` so that a
failed elaboration check (```ORI_ASSERT_INIT``) stops the build.

``secded_vectors``
  Requirement: SECDED on header and payload, "checked for every single- and double-bit error
  against a NumPy parity-check matrix"; flit document "SECDED code"; common-cell document
  ``ori_secded_enc`` / ``ori_secded_dec``.
  Reference: ``dv/model/secded_ref.py`` builds ``H`` from the text of the flit document (check
  bit count, column order, codeword layout) and, in ``prepare``, checks the properties the
  document claims: ``r`` the smallest with ``2^(r-1) >= k + r``, every column of odd weight,
  data columns of weight at least 3 in the stated order, check-bit columns unit vectors,
  columns distinct and nonzero, ``H`` of full rank; then, exhaustively, every single-bit
  syndrome nonzero and distinct, every double-bit syndrome nonzero and equal to no column, so
  the minimum distance is at least 4, and a weight-4 codeword, so it is exactly 4. A failed
  property fails ``prepare`` and the test. It then writes one vector file per width.
  Checks, for (16,11) and (19,13) headers and (39,32) and (72,64) payloads: the encoder
  output for all zeros, all ones, walking ones and walking zeros, and for every data word of
  the 11- and 13-bit codes or 4,096 random words (fixed seed) of the 32- and 64-bit codes;
  each such codeword decoded clean (syndrome 0, no flag, unchanged); for nine codewords (all
  zeros, all ones, two alternating patterns, five random) every single-bit error position and
  every double-bit error pair of the whole codeword, data and check bits: syndrome, corrected
  codeword and data, ``single_o`` and ``double_o`` against the reference; independently of the
  file's expected fields, a single error is corrected back to the error-free codeword and a
  double error is passed through unchanged; the bench's check-bit count
  (``ori_pkg::secded_chk_w``) equals the reference's; the number of vectors read equals the
  number written. Figures: ``RESULT secded_<n>_<k>_single_positions``, ``_double_positions``
  (distinct positions checked, target all ``n`` and ``n(n-1)/2``), ``_single_checked`` and
  ``_double_checked`` (vectors).
  Not checked: errors of three or more bits (the code may miscorrect them, as the flit document
  states); data widths other than the four shipped ones; logic depth or timing.

``axi5_parity_cells``
  Requirement: architecture, "AXI5 poison and data check" (odd parity per data byte on every
  lane, per address byte); common-cell document ``ori_byte_parity_gen``,
  ``ori_byte_parity_chk``; AXI network interface document, "AXI5 poison and data check"
  (``chk[i] = ~^byte[i]``, a last partial byte with its missing high bits zero). Reference:
  the reference model's check bits (``ori_model_axi5_chk``). Checks, for both cells at
  ``Width`` 32, 64 and 128 (the data widths: 4, 8 and 16 byte lanes) and 36 (an address with
  a partial last byte), on every byte lane: all 256 values of the lane (random values
  elsewhere), then 20,000 random words; the generator's check bits equal the model's on every
  lane; the checker reports no lane (``fail_o`` 0, ``any_o`` 0) for the generated bits,
  exactly lane ``i`` (and ``any_o``) for check bit ``i`` flipped, and exactly lane ``i`` for
  each single data bit of lane ``i`` flipped. Figures: ``RESULT axi5_parity_cells_words``
  (24,096), ``RESULT axi5_parity_cells_width_<w>`` (data-bit flips detected). Result (seed 1,
  ``dv/run_test.sh axi5_parity_cells``): passed, build 12.1 CPU-s (part of it from the object
  cache), run 1.1 CPU-s. Not checked: the NIs' use of the cells (the top-level AXI5 tests check
  it at the ports); errors of two or more bits in one byte (odd parity cannot see them).

``fifo_random``
  Requirement: common-cell document ``ori_fifo`` (handshakes, level, clear, no fall-through,
  write and read in the same cycle); the house rule of reset under traffic.
  Checks, for ``Depth`` 1, 2, 3 and 6 (16-bit entries), every cycle against a queue model:
  ``wr_ready_o`` (low when full, also in a cycle with a read), ``rd_valid_o``, ``level_o``,
  ``rd_data_o`` (oldest entry), no X on the outputs; a directed sequence (write and read
  together when empty: the write is taken and readable only the next cycle; fill, then write
  and read together when full: only the read is taken; clear while full with a write and a
  read offered: the clear wins; refill and drain in order) run at the start and at the end;
  random traffic in phases of different write and read rates (balanced, filling, draining,
  both at 100 percent, writes only), a clear in 1 of 128 cycles with random traffic,
  asynchronous reset asserted between edges under traffic twice (outputs empty while in reset,
  traffic resumed from the empty state). Cover counters that must be nonzero: write and read
  offered when full and when empty, write backpressure, read stall, clear with traffic, reset
  under traffic, full.
  Not checked: ``data_t`` other than a 16-bit vector; the contents of entries after a clear or
  reset (only that they are no longer readable).

``rr_arb_random``
  Requirement: switch and VC allocation "round-robin among VCs of equal priority"; common-cell
  document ``ori_rr_arb`` (grant one-hot or zero, only to requesters, highest level first,
  first at or after the pointer, pointer moved by ``update_i`` only; levels above
  ``NumLevels - 1`` count as the top level and ``prio_i`` is ignored with one level; pointer 0
  after reset, as its implementation section states).
  Checks, for ``NumReq`` 1, 3, 5 and 8, each with ``NumLevels`` 1 and 3, every cycle: ``gnt_o``,
  ``gnt_valid_o`` and ``gnt_idx_o`` against a reference arbiter written from that text; on their
  own: ``gnt_o`` one-hot0 and a subset of ``req_i``, no requester of a higher level passed over;
  while all levels are equal, every requester that keeps requesting is granted within
  ``NumReq`` used grants (``RESULT rr_arb_n<N>_l<L>_grants_to_serve``, the longest wait seen,
  target at most ``NumReq``). Stimulus: a directed part (the reset pointer holds without
  ``update_i``, a full rotation with all requesting, each requester alone), random requests,
  levels (including values above the top level) and updates, phases in which a requester keeps
  its request until granted, a phase where a lowest-level requester keeps requesting against
  higher levels, ``update_i`` with no request, asynchronous reset under traffic. Cover counters
  that must be nonzero: used and held grants, update without a request, pointer wrap, a lower
  level passed over and a clamped level (three levels), reset under traffic.
  Not checked: the speculative and non-speculative ordering of the switch allocator (a router
  test); arbiters wider than 8 requesters.

``credit_counter_random``
  Requirement: "credit counters, zero-bubble credit return"; flit document "Credit flow
  control" (one VC streams one flit per cycle over the 3-cycle loop); common-cell document
  ``ori_credit_counter``.
  Checks, for ``Depth`` 1, 3, 4 and 6, every cycle against a counter model: ``count_o`` (reset
  value ``Depth``, minus a consume, plus a return), ``avail_o`` (count above 0 or a credit
  arriving: zero bubble), ``full_o``, count never above ``Depth``, no X. Stimulus: a directed
  drain to 0, a cycle without credit (``avail_o`` low), consumes of a credit arriving at count 0
  (count stays 0), refill; random consumes and returns at several rates, legal only (a consume
  with ``avail_o``, a return while a credit is outstanding); a loop phase in which every credit
  returns exactly 3 cycles after its consume and the sender consumes whenever it can
  (``RESULT credit_counter_d<D>_loop3_rate``, target 1.000 flits/cycle for ``Depth`` >= 3);
  asynchronous reset under traffic (count back to ``Depth`` while in reset). Cover counters
  that must be nonzero: zero-bubble consume, stall at 0, consume and return together above 0
  (``Depth`` > 1), full, reset under traffic.
  Not checked: illegal stimulus (a consume without credit, a return with none outstanding);
  the cell's assertions for these cases are not exercised by this test.

Network
-------

Bench ``dv/tb/network`` (top ``tb``, parameter ``CfgSel``: the reference model's configuration
index, 0 edge XY, 1 edge YX, 2 sensor hub, 3 the test ring of six routers declared in
``dv/tb/network/ori_net_cfg_pkg.sv``; plusarg ``+NET_TEST=traffic|saturate|perf``): one
``ori_network`` with one ``ori_ni_flit_port`` at every endpoint (``ori_pkg::ep_router``), types
from ``ORI_TYPEDEF_NOC``, node register ports idle. Each port is driven by the NI-side agent
(``dv/agents/ni``: a packet source per class with an unbounded source queue, a sink with a
random ``ej_ready_i`` probability that reassembles packets). Expected values: a scoreboard of
the packets sent (exactly once, in order per (source, destination, VC), payload, length, head
and tail framing, source node, class, poison clear); path lengths and latency budgets from the
reference model (``ori_model_path_len``, ``ori_model_latency_budget``); buffer capacities from
the configuration as the specification defines them. Every router and NI error event is
reported and counted; a fault-free run must have none. Credits: the bench keeps, per endpoint
link and VC, flits sent minus credits returned, in both directions, which must be zero after
each drain; then a credit probe runs for every ordered endpoint pair and every VC: with the
destination sink stalled, the source must be able to hand over exactly ``2 + routers *
vc_depth + ni_depth`` flits (two-entry NI class queue, one VC buffer per router on the path,
the NI ejection buffer), so one lost or extra credit on any link of the path fails. A
watchdog fails a test when no flit is delivered for 2,000 cycles while packets are outstanding,
and a global limit when the test does not end.

``network_traffic_edge_xy``, ``network_traffic_edge_yx``, ``network_traffic_hub``, ``network_traffic_ring6``
  Requirement: network generation for mesh, ring and hybrid (network specification
  "ori_network": every neighbour joined to its facing port), XY, YX and up-down routing from
  the reset-default tables, wormhole VC flow with credits, message classes on separate VCs,
  NI flit port injection and ejection, reset.
  Checks: first one packet for every (source, destination, class), then 12 phases of 400
  cycles of Bernoulli packet creation (1 to 30 percent per cycle and source, 1 to 8 flits,
  random class and destination other than the source) with each sink's ready probability
  redrawn per phase (20, 50, 80 or 100 percent, some classes 5 to 100); drain, quiescence
  (nothing outstanding, no partial packet, all endpoint-link credit balances zero, no error
  event) and the credit probe of every pair; then traffic, a reset of 10 cycles under traffic
  (outstanding packets dropped from the scoreboard), three more phases, drain, quiescence and
  the credit probe again.
  Not checked: packets from an endpoint to itself (a route to the input port is a route error
  by the router specification); error injection and error events under errors (router and NI
  tests); tables reprogrammed through the node registers; fairness between sources (only
  progress and order); links between routers are observed only through the end-to-end checks
  and the credit probe, not signal by signal.

``network_saturate_hub``
  Requirement: corner case "saturating all-to-all traffic on the hybrid under a
  forward-progress watchdog".
  Checks: for 20,000 cycles every source keeps at least three packets queued per class
  (random destination, 1 to 8 flits); sinks always ready for the first half, 70 percent in the
  second; the watchdog (2,000 cycles without a delivered flit while packets are outstanding)
  and the scoreboard all along; then drain, quiescence and the credit probe. The delivered
  rate is printed for information (no target).
  Not checked: deadlock freedom in general (one seed and one workload; the tables' legality
  is the model's check ``ori_model_check_tables``).

``network_perf_edge``
  Requirement: zero-load head-flit latency of at most 2 cycles per router plus 4 (18 corner to
  corner); average latency at 0.1 flits/node/cycle within 25 percent of zero-load; at least
  0.30 flits/node/cycle accepted before average latency passes three times zero-load; on the
  edge fabric with XY routing.
  Checks: zero load: for every ordered endpoint pair one 4-flit packet at a time, sinks always
  ready, head latency from the source's ``inj_valid && inj_ready`` cycle to the destination's
  ``ej_valid && ej_ready`` cycle, each pair against ``ori_model_latency_budget``; the number
  of pairs at the specification's 2 per router plus 2 is printed
  (``RESULT zero_load_latency_corner``, router 0 to router 15; ``RESULT
  zero_load_latency_farthest``, the pair of the longest model path). Load: 4-flit packets, class
  uniform over three, Bernoulli packet creation per node at rate / 4 per cycle, destination
  uniform over the other 15 nodes, sinks always ready; each point on an empty network with
  1,000 cycles of warm-up and a 2,000-cycle window (8,000 for the zero-load reference at rate
  0.01), then injection stops and the network drains; packets created in the window are
  measured from their creation cycle (the first cycle their source can present them, source
  queueing included) to tail ejection; accepted throughput = flits ejected in the window per
  node and cycle. Sweep 0.05 to 1.0 in steps of 0.05 (up to 1.0 since the torus's sweep shares
  the test), stopped two points past three times the
  zero-load latency, then three bisection steps between the highest rate at or below that
  line and the lowest above it (none when the sweep stays below it); a point
  whose measured packets do not drain within 6,000 cycles counts as above the line and is
  followed by a reset. ``RESULT avg_latency_0p1`` (rate 0.10) against 1.25 times the
  zero-load reference; ``RESULT saturation_throughput``: the accepted throughput of the
  highest measured rate whose latency is at or below three times zero-load. The sweep table
  (rate, accepted, average latency) is printed. The test fails when a target is missed; all
  figures are printed regardless.
  Not checked: latency under load on the hub or with YX routing (no target); the knee is
  resolved only to the bisection's last step; other traffic patterns (transpose, hot spot).

``network_perf_edge_retry``, ``network_traffic_hub_retry``
  Requirement: link document, "Where it sits" (the link layer adds no cycle on the error-free
  path) and "Cumulative credits"; the latency and throughput figures of ``network_perf_edge``
  and the checks of ``network_traffic_hub`` with ``cfg.link_retry = 1``. Bench configurations
  4 (edge XY) and 5 (sensor hub) of the network bench's configuration package: the shipped
  edge fabric (with the link layer, as shipped) and the sensor hub with it (a bench
  configuration; the hub ships without it); configurations 0 and 1 are the edge fabric with
  the link layer off, for the tests of the VC and credit layer; the reference model runs
  on the same fabric's index (0, 2). Checks: those of ``network_perf_edge`` (``RESULT`` lines,
  targets of the requirements) and of ``network_traffic_hub``; the credit balances read the
  credits returned from each VC's cumulative count in the backward codeword (its increase
  over the previous cycle's word) instead of the credit bits, which the link layer drives 0;
  every link-layer event and every retry, replay or failed flag of a router port or NI flit
  port counts as an error event (the bench is fault-free). With ``cfg.link_retry = 0`` the
  balances read the credit bits as before.
  Not checked: links under errors (no injection on this bench); the backward word's check
  bits are not decoded by the bench (a bad word shows as a ``LinkErrBwd`` event, which fails
  the test); saturation and gating tests with the link layer on; the edge YX and ring fabrics
  with it on.

``network_gating_edge``, ``network_gating_hub``
  Requirement: item 14, clock-gate enables on idle routers; the zero-load latency target with
  gating on (router specification, "Clock gating": a wake-up costs no cycle). Bench
  ``+NET_TEST=gating``: ``ori_net_gate_if`` drives every router's ``clkgate_en_i`` and probes
  every router's gated clock. Checks: zero-load head latency of every ordered endpoint pair
  (one 4-flit packet at a time, measured as in ``network_perf_edge``) with gating off, then
  with gating on, each packet sent only once every router's gate is closed: every pair equal
  to its value with gating off and within ``ori_model_latency_budget``; on the edge fabric the
  corner-to-corner value, router 0 to router 15, at most 18 (``RESULT
  zero_load_latency_corner_gated``); no gated cycle while gating is off; six phases of random
  traffic (random rates, lengths 1 to 8, classes, destinations, sink backpressure) separated by
  idle gaps with gating on: scoreboard, quiescence and credit balances, and gated cycles on
  every router; over these phases the routers' performance events and the NI flit ports'
  events against the C++ counter model (every packet sent goes into ``ori_model_cnt_add``):
  the flits of every router output port and the injected and ejected flits of every NI per
  class equal the model, busy and stall pass ``ori_model_cnt_check`` for the window; in every
  cycle of the run, for every router, the gated clock misses exactly the
  edges that ``gated_o`` announces.
  Not checked: the NI clock gates (not in this bench; ``top_gating_*``); latency under load
  with gating on.

Clock-domain crossing
---------------------

Benches in ``dv/tb/cdc`` (top ``tb``), written from the clock-domain crossing document
(``ori_cdc_fifo``, ``ori_axi_cdc``, ``ori_apb_cdc``, ``ori_rst_sync``) and the common-cell
document (``ori_rst_sync``). Clocks are generated in the bench with their real periods in
picoseconds and random start phases (from the fixed seed). Each side of a crossing is driven
and sampled 50 ps after its own rising edge, and a handshake is decided at the next rising
edge from the values driven and sampled then. Each bench prints ``TEST PASSED`` only when its
checkers found no mismatch, every cover counter was hit and no ``$error`` or failed
assertion of the design occurred; a watchdog fails a hang.

``cdc_fifo_400_500``, ``cdc_fifo_500_400``, ``cdc_fifo_100_500``, ``cdc_fifo_500_100``, ``cdc_fifo_333_500``, ``cdc_fifo_500_77``
  Requirement: "gray-coded asynchronous FIFOs" at every interface; clock-domain crossing
  document ``ori_cdc_fifo`` (Depth entries, not full / not empty, throughput of one entry per
  cycle of the slower side, latency 3 to 4 read-clock cycles, both sides reset together).
  Bench ``tb_cdc_fifo.sv`` with ``ori_tb_cdc_fifo_checker``: ``Depth`` 8 and 32 (32-bit words,
  a sequence number in the top half), each instance on its own clock pair; write/read clocks
  400/500, 500/400, 100/500, 500/100, 333/500 (period 3.004 ns) and 500/77 MHz (12.988 ns).
  Checks, against a scoreboard queue: every word read once, in order, unchanged (no loss,
  duplicate or reorder); ``rd_valid_o`` never high with no word outstanding (also right after
  a reset), once high it stays high with ``rd_data_o`` unchanged until read; ``wr_ready_o``
  falls only with a write; never more than ``Depth`` words outstanding; no X on the
  handshake outputs out of reset. Phases: no stalls on either side (warm-up, then a window of
  4,000 cycles of the slower clock: ``RESULT cdc_fifo_<w>_<r>_d<D>_throughput``, words taken on
  the slower side per slower-clock cycle, target 1.0; the test fails below it; again for 1,000
  cycles after the resets, ``_throughput_after_reset``); latency: 200 single words into the
  empty FIFO, the reader always ready, the read clock stretched by a random fraction of a
  period before each, counted as read-clock edges after the write's edge up to the edge after
  which ``rd_valid_o`` is high (``RESULT ..._latency_min`` target at least 3,
  ``..._latency_max`` target at most 4; the test fails outside); fill with the reader stalled:
  exactly ``Depth`` words are taken and ``wr_ready_o`` stays low (twice); 16 phases of random
  write and read rates (10 to 100 percent each); three resets of both sides with words in
  flight, asserted together between edges, each side released two of its own clock edges
  after the pin (as ``ori_axi_cdc`` does it), ``rd_valid_o`` low at once, ``wr_ready_o`` high
  once released, nothing readable, then traffic restarts. Cover counters that must be hit:
  writes stalled by a full FIFO, read stalls, three resets with words in flight, two fills.
  Not checked: metastability (the simulation resolves every sample; the latency in simulation
  is the lower bound of the specified range); a one-sided reset (not supported by the
  specification); words offered while a side is in reset; the gray code itself (one bit per
  clock), which the design's own assertions check; depths other than 8 and 32.

``cdc_axi_mi``, ``cdc_axi_si``
  Requirement: clock-domain crossing document ``ori_axi_cdc`` (five channels, each an
  asynchronous FIFO in its direction; depths; reset of one side empties both sides of that
  interface while the other keeps running); at 400 MHz endpoint and 500 MHz NoC clock, on the
  edge-compute configuration's AXI bundles, ``EpIsManager`` 1 (MI) and 0 (SI).
  Bench ``tb_cdc_axi.sv`` on the harness ``ori_tb_cdc_axi_harness`` (clocks, channel
  interfaces, the crossing; quiesce inputs low) with one ``ori_tb_cdc_chan`` per channel (AW,
  W, AR from the manager side to the subordinate side; B, R back): random beats held until
  taken, random sink readiness; W in bursts of 1 to 16 beats with WLAST on the last
  (``ori_tb_cdc_wburst_chan``), one burst per AW, at most 2 bursts ahead of their AWs and at
  most 24 AWs ahead of their bursts; as an AXI4 manager must, the bench sends the W burst of
  every AW taken and the AW of every W burst started, also with its sources off, and a drain
  ends only when nothing is owed, offered or in flight. Checks per channel as for the FIFO (in order, no loss or duplicate, no beat
  with none in flight, valid and data held until taken, no X out of reset). Phases: eight
  phases of 2,000 endpoint cycles with random rates on all five channels at once; depth: all
  sinks stalled, all sources offering, beats taken per channel (``RESULT
  cdc_axi_<mi|si>_<ch>_depth``, target ``Cfg.cdc_depth`` = 8 for AW, AR, B and the W or R of
  the other direction, two 16-beat bursts = 32 for W at the MI and R at the SI; the test
  fails on any difference); two endpoint resets and one NoC reset, each asserted between
  edges with beats in flight on every channel while the other pin stays high and its clock
  runs: the sources stop at the assertion (the fence quiesce provides), the sinks stay
  ready; every valid low at once, no beat on either side until traffic resumes 30 endpoint
  cycles after the release, then in-order traffic again.
  Not checked: AXI protocol rules above the valid/ready pair (bursts, IDs; the channels carry
  random payloads); ``scan_mode_i`` high; latency and throughput of the channels (covered
  for the cell by the ``cdc_fifo_*`` tests, not measured through ``ori_axi_cdc``); beats
  offered during a reset; other clock ratios.

``cdc_quiesce_mi_pin``, ``cdc_quiesce_mi_reg``, ``cdc_quiesce_mi_mixed``, ``cdc_quiesce_mi_rerequest``, ``cdc_quiesce_si_mixed``
  Requirement: clock-domain crossing document ``ori_axi_cdc`` (quiesce) and AXI network
  interface document "Quiesce"; edge-compute configuration. Bench ``tb_cdc_quiesce.sv`` on
  ``ori_tb_cdc_axi_harness``: rounds of random traffic on all five channels (W bursts as
  above, in some rounds W well ahead of AW), each round at new random endpoint and NoC clock
  periods of 1 to 8 ns, then a request by the pin (``_pin``), the register bit (``_reg``) or
  either or both (``_mixed``), held, dropped. The bench plays the network interface at the
  NoC side: it takes AW, W and AR at random rates, answers one B per AW and one R beat per AR
  and raises its acknowledge when the request is high, nothing is valid at its port, every
  AW has its W burst and every response is written; it drops it in the cycle after the
  request falls. Expected values from the specification, at every edge:
  manager-side crossing (``_mi_``): from the first endpoint edge after the pin is sampled
  high or the fifth after the register bit rises, ARREADY low, AWREADY low unless W bursts
  lead their AWs, WREADY low unless AWs lack their W; ``noc_qreq_o`` high during every
  reset, rising only with every request accepted before the fence valid at the NoC side
  (the bench then takes them without meeting a valid low), rising and falling within 8
  endpoint plus 8 NoC periods of the request; ``ep_qack_o`` rising only with the request and
  the interface's acknowledge up, high with the request only while every channel of the
  crossing is empty, falling only after the interface's acknowledge fell; in a third of the
  rounds the endpoint's B and R sinks are stalled across the acknowledge, which must wait
  for them; AWREADY and ARREADY high again 6 endpoint edges after the request is dropped.
  ``_mixed`` also resets the endpoint in 40 percent of the rounds while acknowledged (pin
  request kept or dropped during the reset, or the register request held): ``noc_qreq_o``
  stays high until the request is dropped after the reset, the acknowledge returns, no beat
  appears; a pin request dropped during the reset is checked for AWREADY and ARREADY high at
  the fifth endpoint edge after the reset's release (the document's lift edge), before the
  endpoint's sources resume, instead of after the round's drop. ``_rerequest``: the endpoint drops the pin request, waits for ``ep_qack_o`` low,
  sends an AR and requests again at once; the acknowledge must not return before the AR has
  crossed. Subordinate-side crossing (``_si_``): ``noc_qreq_o`` equals the register bit or
  the pin, ``ep_qack_o`` the interface's acknowledge, once the input has been stable for 3
  edges of the receiving clock; handshakes continue while requested; endpoint resets while
  acknowledged as above. Cover counts printed (``INFO``): AWs and W beats through the fence,
  edges with a request held off, edges with the acknowledge waiting for B or R, resets.
  Not checked: ``Lite = 1``; a NoC reset during quiesce; the fence and acknowledge bounds are
  the bench's (a synchronizer and a register), not figures of the specification;
  ``noc_qreq_o`` of the subordinate-side crossing during an endpoint reset (the specification
  says nothing; the bench prints the NoC edges at which it was low with the pin request up).

``cdc_apb_100_500``
  Requirement: clock-domain crossing document ``ori_apb_cdc`` (one APB4 transfer at a time
  from ``clk_cfg`` to ``clk_noc`` and its response back); configuration clock 100 MHz, NoC
  500 MHz.
  Bench ``tb_cdc_apb.sv`` with ``ori_tb_cdc_apb_checker``: 3,000 random reads and writes
  (random address, data, strobe and protection; back to back or with 1 to 2 idle cycles)
  from an APB4 manager on the configuration side; on the NoC side a register model (256
  words, strobes honoured, ``pslverr`` and no write for addresses with bit 12 set) with zero
  wait states for the first fifth and 0 to 5 random wait states after. Checks: each
  configuration-side transfer appears exactly once on the NoC side with the same direction,
  address, protection and, for writes, data and strobe, as a setup phase followed by an
  access phase held stable until ``pready``; no NoC-side transfer without one waiting; the
  configuration side completes only after the NoC-side transfer, with its ``prdata`` (reads)
  and ``pslverr``; the number of transfers on both sides is equal. The configuration cycles
  from setup phase to ``pready`` are printed for information (no target in the
  specification). Cover: reads, writes, ``pslverr``, wait states, back-to-back transfers.
  Not checked: a reset of either side during a transfer; other clock ratios.

``cdc_rst_sync``
  Requirement: "reset synchronizers at every interface"; ``ori_rst_sync``: asynchronous
  assertion, synchronous release through two flops, ``scan_mode_i`` passes the pin reset.
  Bench ``tb_cdc_rst_sync.sv`` (500 MHz): 200 assertions and releases at random points between
  edges (``rst_no`` low 1 ps after ``rst_ni`` falls, low while ``rst_ni`` is low, high exactly
  at the second rising edge after the release: ``RESULT cdc_rst_sync_release_edges_min`` and
  ``_max``, target 2); 20 pulses shorter than a quarter period; with the clock stopped the
  assertion is immediate and no release happens until the clock restarts (then two edges);
  ``rst_no`` never rises outside a rising clock edge out of scan mode; in scan mode, entered
  and left in reset, ``rst_no`` follows ``rst_ni`` in both directions with and without a
  clock.
  Not checked: a change of ``scan_mode_i`` out of reset (static in functional operation by
  specification); metastability of the first flop.


Subordinate interface (SI)
--------------------------

Bench ``dv/tb/si`` (top ``tb`` in ``tb_si.sv``, parameters ``CfgSel``, ``NodeId``, ``Lite``;
plusarg ``+si_test=random|directed|reset|lite|wfull`` of ``ori_si_test``, ``pairing``
(``ori_si_pairing_test``), ``fence`` (``ori_si_fence_test``), ``quiesce``
(``ori_si_quiesce_test``)): ``ori_ni_node`` (``IsMi`` 0) of the NI agent's shared harness (the SI, the AXI
adapter, ``ori_axi_checker`` with every rule on). Its ejection inputs are driven by
``ori_si_flit_drv`` as the NI flit port's ejection buffers would present them (per class a queue
of flits, a presented flit held until taken, random gaps, per-class hold), acting as every MI
node of the configuration; every transaction takes the lowest free slot of its source's
outstanding table with the slot's epoch, as its MI would (``ori_si_scoreboard``: a response frees
the slot; a slot freed without a response, its transaction lost and answered by the MI's
timeout, advances its epoch). Its injection outputs go to ``ori_ni_sink`` (random ready); its
AXI manager port to a memory-backed subordinate agent (AXI4-Lite agent for ``Lite = 1``) with
random ready, valid and latency. The layouts are the NI agent's ``ori_ni_layout``. The
subordinates answer by address (``ori_si_resp_map``). Expected values: the transactions sent and
the subordinate agent's own responses and data; for AXI4-Lite, a reference memory. Every B and
R packet is checked for the slot and epoch of its request. ``ori_ni_ctl_if`` holds reset, the
timebase (a tick every ``prescale + 1`` cycles; the subordinate limit 512 ticks of 64 cycles
unless a test sets another), quiesce, fence clear and the event counts.

``si_random_edge`` (edge, SI at router 9), ``si_random_hub`` (sensor hub, SI at router 6)
  Requirement: SI ID remapping, W packets that overtake their AW, 16 outstanding; SI
  specification "Identification and order", "Reads", "Writes".
  Checks, per outgoing ID at quiescence of each of ten phases of 300 random transactions from all
  MI sources (every burst type, length, size, strobes, random tags; backpressure redrawn per
  phase; VC2 held now and then so that W packets come ahead of their AW; 6 % of the writes with
  poisoned beats, 4 % truncated): outgoing ID ``{source, tag}``; AW/AR fields; WSTRB, WDATA,
  WUSER of beat 0, WLAST; one B per write with its tag, slot and epoch and the subordinate's
  response (SLVERR for truncated or lost W packets; for poisoned beats as below); R packets per
  burst with tag, slot, epoch, beats, data, a new packet exactly where RRESP changes, ``last``
  on the final packet. ``RESULT si_w_ahead_of_aw`` (target at least 1).
  Poisoned W beats (architecture, "AXI5 poison and data check"; expected values from the AXI5
  model, ``ori_model_axi5_w_beat`` and ``_bresp``): at an SI with the extensions (the edge
  fabric's AXI4 SIs, so ``si_*_edge`` at router 9) a poisoned beat is expected with WPOISON, its
  data and its strobes, and the B is the subordinate's; without them (``si_*_hub``, AXI4-Lite)
  WSTRB 0 and B SLVERR as before. A truncating tail that carries a whole beat (one flit per
  beat) is a poisoned beat, and a tail on the last beat's only flit leaves the packet complete;
  the beats after the tail (and a truncated beat of several flits) stay WSTRB 0 with B SLVERR.
  WPOISON is checked on every beat at the subordinate (0 wherever not predicted), and at an
  AXI5 SI a monitor checks AWADDRCHK, ARADDRCHK and WDATACHK in every valid cycle (``axi5: ...
  checked in N cycles``; a wrong bit, or no cycle checked, fails the test). This applies to
  every test of this bench (``si_*``).

``si_directed_edge`` (edge, SI at router 9)
  Checks: W before AW with VC2 held; poisoned and truncated W packets; poisoned AW heads (a
  marker; their W packets drained); exactly 16 reads and 16 writes outstanding at the AXI port
  (``RESULT si_max_outstanding_reads``, ``_writes``, target 16); every burst shape; heavy
  backpressure.

``si_pairing_edge`` (edge, SI at router 9), ``si_pairing_hub`` (sensor hub, SI at router 6)
  Requirement: items 2 and 4 of the interface redesign (W pairing by ``{source, slot}``, the
  pending-write store indexed by ``{source, slot}``, a stale entry replaced); specification
  "Writes: pending-write store and W pairing".
  Checks: a lost W packet (the next W presented after its AW was taken): the lost one issued with
  ``len + 1`` WSTRB 0 beats and B SLVERR, one ``poison_rsp``, the next one paired (also two lost
  in a row); a lost W packet with the next W packet ahead of its AW: that W is drained (one
  ``discard``) and nothing is issued until the source's next write fills both (two
  ``poison_rsp``, both B SLVERR) and pairs; a lost AW with the next AW before or after its W
  reached the front (the W drained, one ``discard``); a W whose AW never comes, drained after
  36 to 84 cycles with a limit of 10 ticks of 4; a slot reused while its stale AW is stored (the
  new AW of the next epoch replaces it, one ``discard``, the stale AW never reaches the
  subordinate, the new write pairs), also with the new W ahead of its AW; a stale W waiting at the
  front when its slot is reused (drained, one ``discard``); a mix of 240 writes with about 10 %
  lost W and 10 % lost AW packets (``poison_rsp`` equal to the lost W packets, ``discard`` to the
  lost AW packets).
  Not checked here: a full order FIFO (``si_order_full_edge``).

``si_order_full_edge`` (the build of ``si_pairing_edge``, ``+si_test=order_full``)
  Requirement: specification "Writes: pending-write store and W pairing", AW arrival (a full
  order FIFO takes no entry, the AW is still stored and pairs with its W packet).
  Checks, from two sources in turn: 16 writes whose W packets are all lost fill the source's
  order FIFO; the MI times the first out and reuses its slot with the next epoch; that AW
  arrives at the full FIFO (the write store's ``OrderFifoFull`` cover point), replaces the
  stale entry (one ``discard``) and takes no order entry; its W packet fills the 15 other lost
  writes one after the other (15 ``poison_rsp``, each B SLVERR, WSTRB 0 beats at the
  subordinate) and then pairs with its own AW (B of its page, data at the subordinate); the
  timed-out write never reaches the subordinate; no AW is issued before a W packet arrives.
  Not checked: a W packet lost after the FIFO was full (the specification leaves that loss
  undetected by order until the slot is reused).

``si_fence_edge`` (edge, SI at router 9)
  Requirement: item 8 of the interface redesign (SI isolation of a hung subordinate);
  specification "Subordinate time-out and fence", "Answers of the SI".
  Checks, with a subordinate limit of 150 ticks of 4 cycles: 100 clean transactions; then the
  subordinate never raises BVALID or RVALID: with 8 writes and reads at it, ``sub_timeout``
  pulses once between 596 and 800 cycles after the first request, ``stat_o.fenced`` rises, and
  every held transaction is answered SLVERR toward its MI (B, or ``len + 1`` R beats of zero
  data) with its slot and epoch; 20 later requests are answered SLVERR by the SI with no AW or
  AR handshake at the AXI port; ``fenced_rsp`` pulses 28 times; the fence stays; the endpoint is
  reset (subordinate agent and checker) and ``fence_clear_i`` pulses: the fence falls and 200
  transactions complete normally.
  Not checked: a subordinate that withholds AWREADY or WREADY only (the same timer).

``si_fence_rd_edge``, ``si_fence_epoch_edge`` (edge, SI at router 9)
  Requirement and checks as ``si_fence_edge``, with the hung transactions all reads
  (``si_fence_rd_edge``: only the read timers can fence) and with random nonzero epochs in both
  (every answer of the SI must carry the request's slot and epoch, which the scoreboard
  compares). Added for surviving mutants of ``make mutants`` (section "Mutants").
  Not checked: as ``si_fence_edge``.

``si_timer_progress_edge`` (edge, SI at router 9)
  Requirement: subordinate interface specification, "Subordinate time-out and fence": a
  transaction that waits while the subordinate serves others does not age. Added for a
  surviving mutant of ``make mutants``.
  Checks: limit 24 ticks of 4 cycles; 12 reads of 16 beats, then 12 writes of 16 beats, queued at
  a subordinate that answers after 0 to 2 cycles without backpressure; every transaction
  completes with its page's response (scoreboard), no ``sub_timeout`` event, the fence stays
  low.
  Not checked: the wait of each transaction (not measured; the batch is sized so that the last
  ones wait past the limit).

``si_quiesce_edge`` (edge, SI at router 9)
  Requirement: item 14 (quiesce), the SI's part; "Quiesce".
  Checks, four rounds: 12 transactions delivered (subordinate latency 100 to 300 cycles), then
  ``quiesce_req``; 10 more while it is high: each answered SLVERR by the SI (never at the
  subordinate, ``fenced_rsp`` once each); ``quiesce_ack`` never high while the subordinate holds a
  transaction, rising once it holds none, staying high with ``stat_o`` mirroring it and
  ``fenced`` 0, falling in the cycle after the request falls; then 60 transactions complete.

``si_ctrl_events`` (``ori_ni_si_ctrl`` alone)
  Requirement: subordinate interface specification, "Control", "Events", "Quiesce"
  (``fenced_rsp`` once per SI answer, a B and an R answer may end in one cycle; ``discard``
  from several sources; both through pending counts saturating at 15).
  Checks: every cycle's registered ``discard``, ``fenced_rsp`` and ``poison_rsp`` against a
  model of the pending-count rule written from the specification (a pulse when the count or a
  source is nonzero, the count ``min(count + sources - pulse, 15)``): answer bursts of 1, 8, 15,
  16 and 40 cycles with both answers (2, 16, 30, 31, 55 pulses), discard bursts of two, three
  and four sources, 2,000 cycles of random sources; an expiry sets ``fenced_o`` and
  ``blocked_o`` in the next cycle and pulses ``sub_timeout`` once, a later expiry while fenced
  does not, ``fence_clear_i`` clears both; a quiesce request raises ``blocked_o`` in the next
  cycle, no acknowledge while a transaction is held or a queue is not empty, the acknowledge
  once neither, held while the request stays, falling with it; ``idle_o`` at the end.
  Not checked: whether the assembled SI can end a B and an R answer in 16 cycles in a row (the
  saturation of the answer count; by reasoning it cannot, see "Coverage").

``si_wfull_edge`` (edge, SI at router 9)
  Requirement: a subordinate that holds WREADY low never holds VC1 in the network;
  specification "Subordinate interface (SI)" (a W head is taken only with room for the whole
  burst), "Store-and-forward".
  Checks: with WREADY held low for 3,000 cycles, 24 writes (16-beat bursts and bursts of 1 to 4
  beats) and 12 reads from every source: once a W packet's head is taken every flit of it is
  taken without a stall (longest stall inside a taken packet: 0 cycles; a stall over 2 cycles
  fails), W heads then wait on VC1 (some W flits left untaken: the SI did not take heads
  without room), and every read completes while the writes wait; then WREADY is raised and
  every write and read completes and is checked as in ``si_random_edge``.
  Not checked: the size of the SI's W buffer (the specification gives none; 2 W heads were
  taken with WREADY low); VC1 behaviour inside the network (the SI bench has no network).

``si_reset_edge`` (edge, SI at router 9)
  Requirement: reset under traffic.
  Checks: three times: random traffic with backpressure, reset asserted for 6 cycles at a
  random point with transactions in flight on every channel, everything in flight dropped,
  then 200 random transactions checked as in ``si_random_edge`` from the fresh state (no stale
  response, no lost or duplicated transaction, protocol checker clean).
  Not checked: behaviour during the reset cycles themselves beyond the checker's rules.

``si_reset_events_edge`` (edge, SI at router 9)
  Requirement: reset; subordinate interface specification, "Answers of the SI"
  (``stat_o.fenced_rsp`` pulses once per transaction answered by the SI, ``evt_o`` once per
  event). Added for a surviving mutant of ``make mutants`` (section "Mutants").
  Checks: three rounds, the first from the power-up reset: 300 cycles with no transaction
  delivered, in which ``stat_o.fenced_rsp`` and every ``evt_o`` bit stay low; 12 clean
  transactions that complete normally (scoreboard as in ``si_random_edge``), after which both
  stay low for 50 more cycles; a reset of 10 cycles.
  Not checked: pulses of transactions in flight at a reset.

``si_lite_edge`` (edge, AXI4-Lite SI at router 12)
  Requirement: AXI4-Lite SI; specification "AXI4-Lite SI".
  Checks: six phases of 250 random transactions (every burst type, length and size, partial
  strobes, 10 % exclusive on OKAY pages) from all sources: write bursts reach the subordinate
  as one single transfer per beat (count), and the subordinate's memory after each phase
  equals a reference memory that applies each beat at its INCR, WRAP or FIXED address with
  its lanes and strobes; one B per burst with the worst response of its transfers (DECERR
  over SLVERR over OKAY); every R beat with the data of the reference memory in its lanes and
  the subordinate's response, packets with ``last`` on the burst's final packet; exclusive
  reads and writes answered OKAY; per source and tag, responses in order.
  Not checked: the memory effect of an exclusive write (the specification does not say whether
  it is performed; those slots are not compared); the exact packetization of Lite R data (any
  split with one response per packet is accepted); order between different sources; the
  number of single transfers outstanding at the AXI4-Lite port (up to 165 reads seen; the
  specification states 16 outstanding reads for the SI without saying whether it counts Lite
  transfers).


End to end: MI to SI through the network
----------------------------------------

Bench ``dv/tb/e2e`` (top ``tb`` in ``tb_e2e.sv``, parameter ``CfgSel``; plusarg
``+e2e_test=random|lite|timeout|fence``): the NI agent's shared harness: ``ori_ni_fabric``
(``ori_network`` and a flit port per endpoint), at every MI router ``ori_ni_node`` (an MI) behind an
AXI manager agent (AXI4-Lite manager on an MI-Lite), at every SI router ``ori_ni_node`` (an SI) in
front of a memory-backed subordinate agent (AXI4-Lite on an SI-Lite) answering by
``ori_si_resp_map``; the AXI checkers of the node harnesses (burst legality at the SIs only);
``ori_e2e_ovt_mon`` at each SI's flit port counts W packets offered before their AW was taken.
The MI limit (1000 ticks of 64 cycles) and the SI subordinate limit (512 ticks) are set in
``ori_e2e_ctl_if`` and copied to each endpoint's ``ori_ni_ctl_if``. Expected outcomes: the
reference model over DPI and ``ori_e2e_scoreboard``'s reference memory, as before.

``e2e_random_edge`` (edge XY), ``e2e_random_hub`` (sensor hub)
  Requirement: items 1 to 9 end to end (AXI4 bursts through the final routers and interfaces),
  the requirements' corner case "W overtaking AW across VCs", MI address decode and DECERR,
  burst legality, SI-Lite and (hub, router 5) MI-Lite.
  Checks: eight phases of 60 transactions per manager (edge 3,840 in all, hub 1,440): random
  bursts of every type, length, size and strobe pattern, IDs 0 to 15, all managers to all
  subordinates, 4 % outside the map (DECERR on every beat, RLAST in place), 3 % illegal bursts
  (SLVERR); phases with no backpressure, random backpressure and W-before-AW managers, slow
  subordinate read data (VC2 backs up behind reads while W packets move on VC1) and heavy
  backpressure. Every B and R response (RESP per beat, RDATA in the beat's lanes, RLAST, ID and
  order per ID through the agents' matching) against the prediction; each subordinate's memory
  against the reference after each phase; no protocol violation on any AXI port. At every port
  with the AXI5 extensions (edge fabric, model ``ori_model_axi5_on``) a monitor checks the check
  bits the fabric drives (RDATACHK at the MIs; AWADDRCHK, ARADDRCHK, WDATACHK at the SIs) in
  every valid cycle, and no R beat may carry RPOISON (nothing is poisoned in this bench); this
  holds for every ``e2e_*`` test. Figure:
  ``RESULT e2e_w_ahead_of_aw`` (target at least 1).
  No ``timeout``, ``late_drop``, ``discard``, ``lost_rsp`` or ``sub_timeout`` event at any MI or
  SI.
  Not checked: latency and throughput figures (other tests measure those); reprogrammed
  address regions; poisoned packets inside the network (SI bench covers poisoned and truncated
  W packets at the SI boundary, ``e2e_timeout_edge`` a subordinate that never answers); reset
  under traffic end to end.

``e2e_timeout_edge`` (edge XY)
  Requirement: the reliability items (a lost response never hangs the manager), end to end;
  specification "Timeout".
  Checks: a checked phase of 30 transactions per manager; then, with a tick every 16 cycles, an
  MI limit of 20 ticks and the SI's subordinate timeout off (so that the MI's timeout answers;
  the SI's fence has its own test), a 4-beat read and a 4-beat write from the first AXI4
  manager that the first AXI4 subordinate takes and never answers: the MI answers each with SLVERR (4 R beats,
  RLAST on the last) between 304 and 636 cycles after its address handshake, one ``timeout``
  event at that MI and no ``late_drop``; after three more limits, with the default limit, a
  checked phase of 40 transactions per manager with backpressure and W-before-AW managers, and
  no further ``timeout`` event.
  Not checked: a response lost inside the network (poison is not carried on injection; the MI
  bench covers it); the state the unanswered transactions leave at the SI (its write slot and
  read count stay taken, as for any subordinate that never answers).

``e2e_fence_edge`` (edge XY)
  Requirement: item 8 of the interface redesign end to end (a hung subordinate is isolated by
  its SI before the MI's timeout); SI specification "Subordinate time-out and fence".
  Checks: a checked phase of 30 transactions per manager; then, with a tick every 4 cycles, the
  MI limit at 400 ticks and the SI limit at 200: a 4-beat read that the first AXI4 subordinate
  takes and never answers is answered SLVERR by its SI (4 beats, RLAST on the last) between 796
  and 1,040 cycles after its address handshake, one ``sub_timeout`` at that SI, no ``timeout``
  at the MI; a write and four more requests to that SI while fenced are answered SLVERR within
  500 cycles each and reach no subordinate; the endpoint is reset (subordinate agent and AXI
  checker) and ``fence_clear_i`` pulses; a checked phase of 40 transactions per manager to every
  subordinate follows with no ``sub_timeout`` or ``timeout`` event.

``e2e_lite_edge`` (edge XY)
  Requirement: AXI4-Lite SIs at routers 12 and 13 of the edge configuration.
  Checks: as ``e2e_random_edge`` with all traffic (2,560 transactions) to the two SI-Lite
  routers, including exclusive reads and writes (answered OKAY).
  Not checked: the MI-Lite on the edge fabric (the edge configuration has none; the hub's
  router 5 is covered by ``e2e_random_hub``).


Registers and status chain
--------------------------

Benches in ``dv/tb/regs`` (top ``tb``), written from the register specification ("Global
registers", "Status chain", "Timeout timebase", "Status-chain master", "Chain stop",
"Latency"), the router specification ("Node registers") and the AXI network interface
specification ("Address decode"). APB4 stimulus comes from the APB manager agent
``dv/agents/apb`` (``ori_apb_manager``: blocking ``read``, ``write`` and ``write_strb``,
``idle``; random idle cycles between transfers in ``[idle_min, idle_max]``, back-to-back
transfers at zero, random request values while ``psel`` is low, a ``pready`` time-out of
``max_wait`` cycles reported as an error; ``ori_apb_if_adapter`` maps ``ori_apb_if`` onto a
design's ``ORI_TYPEDEF_APB`` structs). Expected values: the bench's own table of the global
registers (offsets, fields, reset values, ``ori_tb_regs_pkg``), configuration readback numbers
typed in the bench from the architecture's configuration table, a timebase model written in
the bench from the specification, node register contents from node models written from the
node specifications (``ori_tb_router_node``, ``ori_tb_ni_node``, ``ori_tb_cnt_node``) and, at
the top level, reset route-table entries from the C++ model (``ori_model_table_entry``) and
the reset address map of the configuration. Cycles are counted in ``clk_noc``.

Register map 2.0 (register specification, "Node register window"): the benches reach every
node register through the window, one APB transfer at ``0x20000 + 0x1000 * node + offset``
per chain access, and check after each one its PSLVERR and PRDATA (zero after a failure),
``NODE_ERR`` (the flag of the failure: node_err, timeout, unanswered or strobe; zero after a
good access), ``NODE_ERR_ADDR`` (``{write, node, offset}`` of the failure) and the
write-1-to-clear of ``NODE_ERR``. Where the descriptions below name ``CHAIN_STATUS`` busy,
done and err they now read: the chain master's busy count, the transfer's PSLVERR and
``NODE_ERR``; ``CHAIN_RDATA`` reads as PRDATA. Checks of the indirect window that have no
counterpart any more and were dropped with its registers: ``CHAIN_ADDR`` and
``CHAIN_WDATA`` read/write, field masks and strobes (``regs_global``, which checks the same on
``QUIESCE_REQ`` and the timeout registers), overrun (a go while busy cannot be made: the APB
transfer holds the bus until the chain answers), ``CHAIN_RDATA`` kept across a write, and a
misaligned node offset reaching a node (``paddr[1:0]`` select nothing; the benches send such
transfers and expect the aligned access). Busy counts are exact from one run now (the ending
word's cycle), and each ``RESULT chain_busy_*`` line has a ``_pready_wait`` line beside it:
busy + 1 PREADY-low cycles (the access starts in the first access-phase cycle, PREADY comes
one cycle after the last busy cycle, register specification, "Latency"). New checks:
``regs_global``: ``ERR_GROUP`` against 40 group input patterns (bits from the router count up
read 0, writes ignored), unanswered window reads and writes (PSLVERR within 16 wait cycles,
``NODE_ERR.unanswered``, ``NODE_ERR_ADDR`` kept while ``NODE_ERR`` is nonzero, cleared bit by
bit), a window write with a strobe clear (``NODE_ERR.strobe``), window addresses in the
random phase, ``VERSION`` 2.0, the removed ``CHAIN_*`` offsets answering PSLVERR;
``regs_chain_*``: every window transfer's PREADY cycle one cycle after its ending word, a mute
node's PSLVERR with ``NODE_ERR.timeout`` after the time-out and its late answer dropped, every
strobe pattern of a window write answered PSLVERR with no chain word and no node access, the
tag retry made as the next window transfer without idle cycles; ``regs_chain_top_*``: failed
reads return 0, region base and limit as page numbers (bits above the page width read 0).

``regs_window_top_hub`` (``ori_noc_hub``; the build of ``regs_chain_top_hub``, ``+top_steps=window``)
  Requirement: register specification "Node register window" through the APB crossing.
  Checks: back-to-back window transfers (no idle cycles) at every router position to every
  node kind: an MI region limit written, read back in the next transfer and restored, the
  error-log node's ERR_STATUS and a counter (0 on the idle fabric), a route-table entry
  written and read back, the counter node's NI_STATUS, a counter-node word that is no
  register (PSLVERR, node_err), the link-log range 0xC00 - 0xFFF (PSLVERR: no link layer in
  the shipped configurations), node indices 8, 13, .. 28 with no stop (PSLVERR, unanswered);
  each transfer's PREADY-low cycles in ``clk_cfg`` against a global register's (ID) in the same
  run, within the chain's busy count of the specification divided by 5 (rounded down) and the
  same rounded up plus two (``RESULT window_wait_*_hub``).
  Not checked: a chain time-out through the real fabric (every real node answers; the mute
  node of ``regs_chain_n8`` and ``regs_chain_n16`` covers it); the edge fabric (its top build
  is the expensive one; ``regs_chain_top_edge`` makes window accesses there).

``regs_global``
  Requirement: item 13 (register block on APB4); register specification "Global registers",
  "Interrupts", "Quiesce" and "Timeout timebase"; reliability specification "Summary chain
  and interrupts".
  Three ``ori_cfg`` instances in parallel: edge XY and edge YX (32-bit APB address), sensor hub
  (12-bit APB address); the chain output returns to its input through one register; the
  summary inputs and the quiesce acknowledges are driven by the test.
  Checks: reset value of every register (ID, VERSION 1.0, CFG_TOPO, CFG_WIDTH, CFG_EP against
  the architecture's numbers, CTRL 0x3, TIMEOUT_LIMIT 1024, TIMEOUT_PRESCALE 63, CHAIN_STATUS
  0, CHAIN_CMD and CHAIN_CLEAR read zero, IRQ_STATUS the summary inputs, IRQ_ENABLE and
  IRQ_TEST 0, SI_TIMEOUT_LIMIT 512, CNT_CTRL 0x1, QUIESCE_REQ 0, QUIESCE_ACK the
  acknowledges); CTRL, ``timeout_limit_o``, ``si_timeout_limit_o``, ``cnt_ctrl_o``,
  ``quiesce_req_o`` and the interrupt outputs after reset; writes of
  random, all-ones and zero values to every RO register change nothing and answer without
  PSLVERR; CTRL read/write for every field value with the reserved bits written ones (read
  zero), ``clkgate_en_o`` and ``err_report_en_o`` unchanged in the access phase and equal to
  the written value in the next cycle; TIMEOUT_LIMIT and TIMEOUT_PRESCALE (field mask 0xFFFF)
  with all-ones, zero, walking ones and random values, ``timeout_limit_o`` equal to the
  written value in the next cycle; CHAIN_ADDR (field mask 0x001F0FFF) and CHAIN_WDATA with
  all-ones, zero, walking ones and random values; every byte strobe pattern on CHAIN_WDATA,
  CHAIN_ADDR, TIMEOUT_LIMIT and TIMEOUT_PRESCALE; ``paddr[1:0]`` ignored; SI_TIMEOUT_LIMIT
  (mask 0xFFFF) and QUIESCE_REQ (32 bits) with all-ones, zero, walking ones, random values
  and every byte strobe pattern, their outputs equal in the next cycle; CNT_CTRL with every
  value of ``{clear, freeze, enable}`` and every strobe pattern: enable and freeze stored,
  clear reads 0 and ``cnt_ctrl_o.clear`` is high exactly in the cycle after the access phase
  of a write with bit 2 set (pulses counted); QUIESCE_ACK with 40 acknowledge patterns
  (bits from ``CFG_EP.endpoints`` up read 0), a write ignored without PSLVERR, and read back
  to back while the acknowledges change every cycle; every combination of CTRL.err_report_en,
  the two summary inputs, IRQ_ENABLE and IRQ_TEST (reserved bits written random): IRQ_STATUS
  reads the inputs, IRQ_ENABLE and IRQ_TEST read back (mask 0x3), ``irq_error_o`` equal to
  ``(summary & enable & err_report_en) | test`` and ``irq_timeout_o`` to ``(summary & enable)
  | test`` once settled; directed: with err_report_en clear an enabled error summary raises
  no error interrupt, IRQ_STATUS still reads it, the timeout interrupt is unaffected and
  IRQ_TEST.error still forces the error interrupt; each output following its summary bit up
  and down (the cycles it takes are printed, the specification gives no figure); PSLVERR on
  reads and writes of unmapped offsets of the block (0x038, 0x03C, 0x05C, 0x060, 0x064,
  0x070, 0x07C) and of addresses with a bit set above the 128-byte
  block (each such bit, aliases of CTRL, CHAIN_WDATA and TIMEOUT_PRESCALE, random), with no
  register changed; 400 random transfers over the map and beyond it with 0 to 3 idle cycles,
  with random summary inputs, against a shadow of the storage fields; a CHAIN_CMD go on the
  looped chain: the request returns unanswered and the access ends with done and err within
  four status reads, far below the time-out; reset with every storage field away from its
  reset value.
  Timeout tick at ``timeout_tick_o``: the first tick 64 cycles after reset and then every 64
  cycles (``RESULT timeout_tick_period_reset``, target 64); every ``TIMEOUT_PRESCALE + 1``
  cycles for prescalers 0, 1, 2, 5, 17 and 100; a prescaler written below the running count
  gives a tick two cycles after the access phase (the new value applies in the next cycle)
  and the new period from there; after the second reset the first tick again 64 cycles after
  reset. Throughout the test (random phase and resets included) the bench's timebase model
  predicts ``timeout_tick_o`` and ``timeout_limit_o`` in every cycle from the writes it snoops
  on the APB bus, and compares ``si_timeout_limit_o``, ``cnt_ctrl_o`` (the clear pulse
  included) and ``quiesce_req_o`` with their registers; every completed read of QUIESCE_ACK
  is compared with the acknowledges of one or two cycles before its access phase (the counts
  of each are printed; the specification's "two cycles later" is not timed more exactly).
  Not checked: reset values of CHAIN_ADDR, CHAIN_WDATA and CHAIN_RDATA (the specification
  gives none); APB wait states (the block has none; the top-level tests cross the APB CDC);
  ``pprot`` (random, ignored); the interrupt outputs cycle by cycle (only settled values and
  that they follow); the summary chain itself (the error-log tests); the prescaler at its
  16-bit maximum (a period of 65,536 cycles).

``regs_chain_n16`` (edge configuration, 16 stops), ``regs_chain_n8`` (sensor hub, 8 stops)
  Requirement: item 13 (status chain to the routers); register specification "Status chain",
  "Status-chain master", "Chain stop" and "Latency".
  One ``ori_cfg`` and a chain of ``ori_chain_stop`` with a router, an NI and a counter node
  model at each stop; stop 3 is built without a router, every stop with index mod 3 = 2
  without an NI, every stop with index mod 4 = 1 without a counter node (``HasCnt`` 0); every
  link of the chain is watched.
  Checks, for every access: exactly one request word on the master's output with the
  CHAIN_ADDR, CHAIN_WDATA and write fields (data zero for a read); the right node model (and
  no other) sees the request one cycle after the word reaches its stop (the stop's request
  register: request word cycle + stop index + 1): 0x000 - 0x3FF the NI, 0x400 - 0x7FF the
  router, 0x800 - 0xBFF the counter node; absent nodes and offsets from 0xC00 up see
  nothing; the response word on the master's input with ``rsp``, ``err``, ``node``, ``addr``,
  ``write``, the request's ``tag`` and data (the node's read data, zero for a write or a stop
  error) in the cycle node ack + N - stop index (or request + N for an error from the stop);
  an index with no stop returns the request word itself after N cycles and the access ends
  with err; CHAIN_STATUS (busy low, done, err, overrun) and CHAIN_RDATA. Access tag: every
  request word's tag is compared with the bench's expectation, which flips after each access
  that the test ends by time-out and at no other time (the first request after a reset sets
  it). Directed: every stop with router, NI, beyond-count, NI-invalid offsets, counter-node
  offsets (a register read and written, 0x800, NI_CTRL written and read, an unmapped word, an
  unaligned offset, 0xBFC, a random word) and 0xC00 - 0xFFF offsets, indices N to N+2 and
  31. Busy cycles counted from the request word to the first
  CHAIN_STATUS read showing busy low, exact by running each access twice with the reads
  shifted by one cycle, against the register specification's "Latency", as ``RESULT`` lines
  with the suffix ``_n16`` or ``_n8``: ``chain_busy_router`` and ``chain_busy_router_stop0``
  N + 3, ``chain_busy_ni_lat1`` N + 3, ``chain_busy_ni_lat2`` N + 4, ``chain_busy_stop_err``
  N + 1, ``chain_busy_cnt`` (counter node, ack one cycle after req) N + 3,
  ``chain_busy_cnt_absent`` (a stop without a counter node) N + 1, ``chain_busy_top_range``
  (offset 0xC00) N + 1, ``chain_busy_no_stop`` (node index beyond the stops) N + 1,
  ``chain_busy_mute_node``
  64 + 4 * N (128 and 96; the mute node is released between the two runs, so that the second
  run finds its stop closed again), ``chain_busy_open_stop`` (another register of the stop
  left open by the mute node) N + 1. Done and err after an unanswered request and cleared by
  the next go; with a mute node holding the access for the whole time-out, a go while busy
  sets overrun, sends no word and leaves the access in progress, three gos during one access
  likewise; overrun sticky, kept by CHAIN_CLEAR without bit 3, cleared with it; CHAIN_RDATA
  kept across a write; 60 back-to-back accesses (no idle cycles, status polled right after
  the go); 300 random accesses with 0 to 4 APB idle cycles and node latencies of 1 to 4
  cycles; a node that never answers (time-out, a later access to the open stop returned
  unanswered at once, the released late answer, with the old tag, dropped by the idle
  master); 24 late answers at 64 + 4 * N + d cycles (d = 0 to 46) against a new access to
  another register of the same stop, served when the stop closed before the new request
  arrived (the late word then reaches the busy master and must not complete it) and
  otherwise forwarded and returned unanswered with err at once (both cases counted, each
  required); the tag: a read of a register whose every read returns new data, on a node whose
  latency sweeps over N + 16 values across the time-out, followed at once by a retry of the
  same register (CHAIN_CMD go as soon as CHAIN_STATUS shows the end), classified from the
  cycle the first response reaches the master: in time (completes with its data, tag kept),
  late with the master idle (dropped), late during the retry (the retry must complete without
  err with its own data, not the late response's, and the late response must arrive before
  the retry's), and the stop still open (the retry returns unanswered, err); the
  late-during-retry case is required, and the in-time and open-stop cases too; the tag test
  fails on a copy of the master whose own-word compare ignores the tag (a deliberate test
  bug, applied to a copy of the RTL and never to the product, run once by hand); a late
  answer ready in the cycle a forwarded word arrives (forwarded word first, answer one cycle
  later on the stop's output); reset with an access open at a stop and with a word in the
  middle of the chain (no word on any link afterwards, CHAIN_STATUS zero, the stop usable
  again).
  Not checked: a go and a CHAIN_CLEAR pulse in the same cycle (one APB transfer at a time
  cannot make them meet); a node that acknowledges without a request (the stop's own
  assertion covers it); two time-outs before a late response returns (the one-bit tag's
  stated limit); the error summary and interrupts (not checked here).

``regs_chain_top_edge`` (``ori_noc_edge``, XY), ``regs_chain_top_hub`` (``ori_noc_hub``)
  Requirement: item 13 through the real chain of every router and MI; router specification
  "Node registers"; AXI network interface specification "Address decode"; register
  specification "Global registers", "Quiesce" and "Performance counters".
  The whole fabric over its APB4 port in ``clk_cfg`` (100 MHz) through the APB CDC, ``clk_noc``
  500 MHz, endpoint clocks 400 MHz, AXI ports idle, 0 or 1 idle cycles between transfers. The
  test runs on the top-level bench's build (``tb_top``, ``+top_test=regs_chain_top_*``: every
  domain reset together for 200 ns, the AXI agents' valid and ready lines held low, clocks
  with the top-level bench's random phases).
  Checks: ID, VERSION, CFG_TOPO, CFG_EP and CTRL through the crossing; at every MI router
  every region register (16 x base, limit, ``{enable, dest}``) against a shadow of the region:
  reset value from the configuration's reset address map, write and read back of random
  values with a random SI destination; in every region a write of a destination that is not
  an SI (a random MI or router without an endpoint, enable bit flipped) answered err and not
  applied (read back unchanged); in one region per MI a destination beyond the router count
  answered err and not applied, and there the reset values written back (the reset
  ``{enable, dest}`` of a region disabled at reset with a destination that is not an SI is
  answered err and the region keeps its value); hub: every route-table entry of every router
  (8 routers x 8 destinations x 2 phases): reset value ``{valid, port}`` from
  ``ori_model_table_entry`` with the even parity bit and no parity error, write and read back
  of a random entry, a write with the injection bit (8) read back with inverted parity and
  the parity-error flag, the reset entry restored; entries of destinations beyond the router
  count and offset 0x7FC answered err; edge: table offsets answered err at every router
  (dimension order); NI offsets answered err at SI routers and routers without an endpoint;
  offsets 0xC00, 0xFFC and a random word of 0xC00 - 0xFFF answered err at every router; node
  indices with no stop answered err (the request returns unanswered). New global registers
  through the crossing: SI_TIMEOUT_LIMIT 512, CNT_CTRL 0x1, QUIESCE_REQ and QUIESCE_ACK 0
  after reset, SI_TIMEOUT_LIMIT read/write, QUIESCE_ACK ignoring a write. Counter node at
  every router: every word of 0x800 - 0x8AC read (0 with the AXI ports idle, GATED_CYCLES
  above 0), every unmapped word read and written and answered err, NI_CTRL written (accepted
  everywhere) and read 0, writes of read-only registers (a port counter, a +0xC word,
  NI_STATUS, MI_RD_COUNT, GATED_CYCLES) answered err and without effect, unaligned offsets,
  0x8FC - 0xBFC answered err. CNT_CTRL end to end on GATED_CYCLES of every router, which
  counts while the idle router's clock is gated: rising in successive passes; held by
  freeze; zero at every router after a clear while frozen and after it; rising after
  unfreeze; held with enable low; held with CTRL.clkgate_en low (no gated cycle) and rising
  again with it set; below its previous value after a clear while counting. Quiesce of every
  endpoint in turn through QUIESCE_REQ (AXI ports idle): QUIESCE_ACK of that endpoint alone
  within 64 reads, NI_STATUS 0x3 (quiesce_req, quiesce_ack) at its router position and 0
  elsewhere, the acknowledge falling after the request is cleared; all 32 bits at once:
  QUIESCE_REQ reads them back, QUIESCE_ACK the endpoints' bits only; NI_FENCED_CNT 0
  everywhere afterwards.
  Not checked: busy-cycle counts through the crossing (the chain benches count them);
  offsets +12 of a region and 0x100 - 0x3FF at an MI (the specification gives them no
  behaviour); traffic routed with reprogrammed regions or tables; the edge YX fabric (same
  chain, covered by ``regs_global`` for its readback only); the error-log node registers at
  0x200 - 0x3FF (reliability specification); counter values under traffic (every counter
  but GATED_CYCLES reads 0 here), saturation, LAT_MAX, NI_FENCED_CNT counting and the
  fence-clear pulse of NI_CTRL (they need AXI traffic and a subordinate time-out);
  err_report_en at the ``irq_error_o`` pin of the fabric (``regs_global`` checks it at
  ``ori_cfg``).

Top level
---------

Bench ``dv/env/tb_top.sv`` (top ``tb``, parameter ``CfgSel``: 0 ``ori_noc_edge`` XY, 1
``ori_noc_edge`` YX, 2 ``ori_noc_hub``). ``tb`` instantiates ``ori_top_harness`` once with the
configuration's types; the harness holds the clocks (NoC 500 MHz, every endpoint 400 MHz, APB
100 MHz, each with a random phase from the seed; the endpoint clocks share one phase, still
asynchronous to ``clk_noc`` and ``clk_cfg``, except with ``+top_ep_phase=distinct``, where each
has its own: in ``top_random_edge``, ``top_hub``, ``top_quiesce_*`` and ``top_reset_edge``,
whose subject includes the clock crossings), the resets and interrupt lines
(``ori_top_ctl_if``), one ``ori_top_port`` per MI and per SI (agent interface, adapter to the
configuration's structs, ``ori_axi_checker``; burst rules off at the MIs, which are sent
illegal bursts on purpose) and the APB agent's interface. Two monitors are bound into the
design for coverage only: ``ori_top_noc_probe`` into ``ori_noc`` (head flits on the links into
every NI flit port, MI timeout pulses) and ``ori_top_vc_occ_mon`` into every router VC buffer
(fill level). Environment ``dv/env`` (``ori_top_env_pkg``): configuration object, environment,
the driver's DPI way (``ori_top_drv``), interrupt agent, traffic and error-injection
sequences, end-to-end scoreboard with one reference memory per SI, error scoreboard, coverage
collector; test classes in ``dv/env/tests``, chosen by ``+top_test``.

Driver. Every register access of the tests goes through the fabric's C driver over DPI
(``ori_drv_dpi_pkg``, stepped way: each access of the driver is one APB transfer of the agent),
serialized by ``ori_top_drv``: bring-up, regions, tables, node accesses, the interrupt service
(``ori_noc_irq_service``), interrupt enable, error injection (``ori_noc_inject_arm``,
``_ctrl``, ``_disarm``, ``ori_noc_inject_route_parity``) and the error counters
(``ori_noc_err_count``, ``ori_noc_ni_evt_count``). Two exceptions: the ID register is read by
the bench itself once at bring-up, and TIMEOUT_LIMIT and TIMEOUT_PRESCALE are written by the
APB agent directly, since the driver's ``ori_noc_timeout_set`` also writes SI_TIMEOUT_LIMIT,
which the register block of this release does not have yet (known-issues list). The direct
chain access stays in the register tests. Node registers are reached through the node register
window (one APB transfer per node register, then the driver's ``NODE_ERR`` check): a PSLVERR of
a window transfer is the block's answer to a failed node access, which the driver reports by
its result code (checked by ``ori_top_drv``), so the APB port counts it without an error of
its own (``window_slverrs``); a PSLVERR of a global register still fails the test. The end of
test reads every error counter of every node with one ``ori_noc_errlog_read`` per node
(counters, no clear): one window transfer per counter and one ``NODE_ERR`` check per node,
instead of the five transfers per counter of the indirect window.

Bring-up (every test): the ID register, the driver's bring-up (ID and version check,
configuration readback compared with the configuration, up-down tables on the hub), region 8
(edge) or 3 (hub) programmed on every MI to map the first unmapped 256 MiB block to the last SI
and read back by the driver, region 0 of the first MI read back and compared with the model's
reset map; then both interrupts are enabled, so that every error a test did not provoke is
serviced and fails.

End-to-end scoreboard. Expected responses from ``ori_model_axi_expect`` (destination, DECERR on
a decode miss, SLVERR for an illegal burst) with the same regions programmed into the model;
read data from the reference memory (a read byte is checked only when no write to it was in
flight during the read; writes of different managers and AXI IDs use disjoint windows). Checks
on every transaction: BRESP, RRESP of every beat, ``len + 1`` R beats with RLAST on the last,
per-ID order, read data, and that the destination SI's subordinate finished the transfer
before the response reached the manager. At each SI: the address decodes to that SI, the AXI
ID's upper bits name an MI router (AXI4 SIs), single full-width transfers at an AXI4-Lite SI.
At the end: nothing open, the number of transfers at each SI equals the prediction, every
subordinate memory equals the reference memory. An error response where OKAY was predicted is
accepted only when the error scoreboard attributes it to an uncorrectable injection on a link
that the transaction's packets cross (request and W from MI to SI on VC2 and VC1, B and R back
on VC0, routes from the model); the OKAY beats of such a read are still checked, its write
bytes become unknown, and its SI's transfer count is no longer predicted. A test that provokes
a timeout forces that transaction's expected response to SLVERR.

Error scoreboard (``ori_top_err_sb``). Each injection is predicted when it is armed: the port
that checks the flit (router output 1..4 at the neighbour's facing input port, router output 0
at the NI flit port, log port 5; the NI injection port at the router's Local input; model
``ori_model_err_site``), the class (header or payload, corrected or uncorrectable), the
syndrome (model ``ori_model_secded_syndrome``); both are cross-checked against the bench's
own topology walk (``ori_model_neighbor``) and SECDED code (``ori_tb_flit_pkg``, written from
the flit document), and the (source, destination) router
pairs whose packets of that VC cross the link (model ``ori_model_route``). Checks: every
fired injection adds one to ERR_CNT of its receiving router, port and class, and at the end of
every test the driver reads every counter (kinds 0 to 3) of every present port: each equals the
prediction, so a fault-free test must read zero everywhere; a capture read by the interrupt
service matches an uncorrectable injection (router, port, VC, kind, syndrome, and SrcID and
DestID of a pair crossing the link, for a header error possibly with the mask's bits applied);
corrected errors never capture; kind 7 (NI event) captures only after an uncorrectable
injection, a route error or a timeout the test provoked, never for decerr or proto_err; a
record with overflow alone (no capture, no timeout) only where the node's previous record held
a capture, which the service's write-back released (an event that would have captured arrived
between the service's ERR_STATUS read and its write-back and, by the reliability
specification, set overflow only); every router that received an uncorrectable error has a
record; every fired uncorrectable injection explains exactly one transaction
(``check_claims``). Which of several injections open on a pair's paths caused a given error
response is not known, so the attribution is a matching of error responses to injections made
before them (each explains at most one): a response is accepted when the matching can grow by
it, moving earlier responses to other injections that explain them too; at the end the
matching is built again over the fired injections alone and must cover every accepted
response and every fired uncorrectable injection. Injections disarmed without firing explain
nothing. With the link layer, an injection at the output link register (site 0) is predicted
as a replay, and one at the site before the replay buffer (INJ_CTRL[4], ``ori_top_inj.pre``) as
without the link layer (count, capture, one explained transaction at the receiving port); for
both, the model's link pair (``ori_top_link_pred``) runs the injection in isolation and gives
what it adds to the link counters, which for site 1 must be nothing (no link event, retry or
replayed flit) with the flit accepted as an error before the link.

Interrupt agent (``ori_top_irq_agent``). When ``irq_error_o`` or ``irq_timeout_o`` is high it
runs the service (IRQ_STATUS, then ERR_STATUS of every node; for a node flagging an error or a
timeout: ERR_CAP_KIND, ERR_CAP_INFO, ERR_CAP_NI, then ERR_CLEAR[0]) and hands the records to
the error scoreboard; it then waits 64 NoC cycles for the summary chain before it looks again.

Error-injection sequence (``ori_top_inj_seq``). Every ``period`` cycles, with at most four
armed, it picks a present link (router output 0..4 or NI injection port 5) whose VC carries
traffic of some MI-SI pair by the model's routes, a VC, header or payload and one or two bits,
and arms a next-flit injection through the driver (``pre_pct``, plusarg ``+top_inj_pre_pct``:
that percentage at the site before the replay buffer, default 0);
it polls INJ_CTRL.arm (driver) and reports each firing. A link and VC is not used again within 3,000
cycles of its last firing, so that two injections never meet in one packet at one input (the
reliability specification leaves a flit discarded before its check uncounted). At the end
the injections that never fired (no flit of their VC passed) are disarmed while the fabric is
idle and left out of the prediction.

Cover points (``ori_top_cov``; ``--coverage-user`` covergroups, plain crosses, and the bench's
own bin counts printed as ``COVERAGE`` lines, since Verilator's ``get_coverage()`` returns 0;
no threshold is applied in this release):

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
     - tests that hit it
   * - ``route``: source MI x destination SI
     - 64 (edge), 9 (hub)
     - ``top_random_edge``, ``top_random_edge_yx``, ``top_reset_edge``, ``top_hub``,
       ``top_err_single_*``, ``top_err_soak_*``, ``top_saturate_hub``
   * - ``shape``: length (1, 2, 3-4, 5-8, 9-15, 16) x size x type x strobe kind
     - 216 (``make coverage`` also counts the 16 bins of the four coverpoints: 232); in the
       plan 192 (208 with the coverpoints): the 24 bins of WRAP with 1 or 9 to 15 beats are
       left out, since WRAP takes 2, 4, 8 or 16 beats and an illegal burst is answered SLVERR
       and not sampled
     - ``top_random_*``, ``top_hub``, ``top_err_single_*``, ``top_err_soak_*``,
       ``top_saturate_hub``
   * - ``resp``: direction x OKAY, SLVERR, DECERR (per B, per R beat)
     - 6
     - OKAY, DECERR and SLVERR of illegal bursts: ``top_random_*``, ``top_hub``; SLVERR of
       errors: ``top_err_payload_*``, ``top_err_header_*``, ``top_timeout_*``,
       ``top_route_parity_hub``, ``top_err_soak_*``
   * - ``occupancy``: router x input port x VC x fill level 0..depth
     - present ports x 3 x (depth + 1) per fabric: 1,344 (edge), 360 (hub); the cross has
       16 x 5 x 3 x 7 = 1,680 bins (1,711 with the coverpoints); in the plan at most 1,251
       (1,282): the bins of absent ports, of levels above the hub's depth of 4, and of the VCs
       that a local input port never carries (an MI sends on VC1 and VC2 only, an SI on VC0
       only) are left out (computed from ``ori_pkg::port_en`` and ``Cfg.ep`` of both fabrics).
       Not analysed: which mesh and ring links carry which VC by the routes, and whether each
       carried VC fills to every level, so 1,251 is an upper bound of the reachable bins
     - every top test; the most from ``top_saturate_hub``, ``top_err_soak_*``
   * - ``err_class``: header corrected, header uncorrectable, payload corrected, payload
       uncorrectable, route, NI event, and the AXI5 classes WDATACHK, RDATACHK and address
       check x log port 0..5 x VC (the AXI5 classes, sampled from the captures matched to a
       prediction, at log port 5, VC 0 only: 3 bins of the plan; ``top_axi5_chk_edge``; the 51
       other bins of these classes are left out as for NI events)
     - 162 (180 with the coverpoints; 108 and 123 before the AXI5 classes); in the plan 90
       (105): left out are route errors at log
       port 5 (route computation is at the router inputs 0 .. 4 only; 3 bins), route errors of
       VC2 at log port 1 (route errors need the route tables, which only the sensor hub has,
       and no request route of its tables enters a router on port 1, by the model's routes as
       walked by ``top_route_parity_sweep_hub``; 1 bin) and NI events at any log port but 5 or
       VC but 0 (an NI event is captured at port 5, VC 0, reliability specification, "Error log
       node"; 17 bins)
     - corrected classes: ``top_err_single_*`` (with ``+top_inj_bins``: injections that fill
       a bin not hit yet first), ``top_err_soak_*``;
       uncorrectable: ``top_err_payload_*``, ``top_err_header_*``, ``top_err_soak_*``; route:
       ``top_route_parity_hub``, ``top_route_parity_sweep_hub``; NI event: ``top_timeout_*``,
       ``top_err_payload_*``, ``top_err_header_*``, ``top_route_parity_hub``, ``top_err_soak_*``
   * - ``irq``: error, timeout interrupt taken
     - 2
     - error: ``top_err_payload_*``, ``top_err_header_*``, ``top_route_parity_hub``,
       ``top_err_soak_*``; timeout: ``top_timeout_*``, ``top_err_header_*``,
       ``top_route_parity_hub``, ``top_err_soak_*``
   * - ``w_ahead``: a W head reaching an SI before the AW of its write
     - 1
     - ``top_w_overtake_*`` (required), also ``top_hub`` and the random tests
   * - ``to_late``: an MI timeout within 3 NoC cycles of a VC0 head arriving at that MI
     - 1
     - ``top_timeout_*`` (required by the test's stricter check: a timeout within one cycle of
       its late response's arrival)

The tests of one configuration share one build (same ``test.f``): edge XY and hub on the flop
view of the RAM wrappers, edge YX on the memory macro models (``dv/tech``; the sensor hub has
no array large enough for a macro), which ``top_random_edge_yx`` and ``top_random_edge_macro``
(the random test of ``top_random_edge`` on seed 2) run; ``regs_chain_top_edge`` and
``regs_chain_top_hub`` run on the edge XY and hub builds.

``top_ref_placement``
  Requirement: the directed test of the reference placement (*TPNoC: An Efficient Topology
  Reconfigurable NoC Generator*, section 4.1): managers at routers 0 and 1, subordinates at 15
  and 8. Each manager writes 12 random bursts to each subordinate (random shapes, data and
  strobes, zero-wait agents), then reads every burst back with the same address, length, size
  and type; each read byte is compared with what was written. Every transaction is printed
  (``PKT``, address handshake to last response in endpoint cycles).
  Not checked: NoC-cycle head-flit latency (the network bench measures it).

``top_random_edge``, ``top_random_edge_yx``
  Requirement: items 7 to 9 and 11 end to end, on the edge fabric with XY and with YX routing;
  the AXI network interface specification (address decode, burst legality, ordering). 120
  transactions per MI from all eight MIs to all eight SIs (the AXI4-Lite SIs at routers 12 and
  13 included) and to the programmed region: INCR, WRAP and FIXED, 1 to 16 beats, narrow
  sizes, partial strobes, AXI IDs 0 to 15, 3 % to the unmapped block (DECERR), 3 % illegal
  bursts of every rule (SLVERR); valid 70 % and ready 60 % on every channel of every port,
  subordinate latency 0 to 20 cycles with read data interleaved across IDs.
  Not checked: exclusive accesses, AxUSER/WUSER/BUSER/RUSER values, AxCACHE/AxPROT/AxQOS at
  the SI.

``top_ordering_edge``
  Requirement: item 8 (a same-ID request to a different destination stalls), item 9 (W
  overtaking AW), DECERR on a miss. (1) The MI at router 2 sends 16 reads, then 16 writes,
  all of one ID, alternating between a subordinate answering after 60 to 80 cycles (router 8)
  and a zero-wait one (router 9): every response must match its own request. (2) DECERR
  requests between same-ID requests to the slow subordinate: R with ``len + 1`` DECERR beats,
  in order. (3) The managers at routers 3 to 6 send 96 requests to the SI at router 10, whose
  subordinate answers after 150 to 200 cycles, so requests back up on VC2, while the manager
  at router 7 writes 16-beat bursts to it.
  Not checked: the stall itself is checked only through its effect on response order and
  data (the overtaking is observed in ``top_w_overtake_*``).

``top_reset_edge``
  Requirement: reset under traffic (sign-off: "reset under traffic"); integration guide
  "Clocks and resets". (1) NoC reset with every endpoint reset in the middle of random traffic
  from all MIs (about 140 transactions open; their write bytes become unknown to the
  scoreboard), bring-up again, random traffic to completion. (2) Endpoint reset of the MI at
  router 3 while the other seven MIs send (its own traffic completed first). (3) Endpoint
  reset of the SI at router 11 while the MIs send to the other SIs (traffic to it drained
  first).
  Not checked: an endpoint reset with transactions of that endpoint in flight (it needs the
  quiesce handshake, whose tests come with the quiesce ports); the transfer counts at the SIs
  after a reset.

``top_irq_group_hub`` (the build of ``top_hub``, ``+top_test=top_irq_group_hub``)
  Requirement: architecture "Errors and reliability" (error group status; the service reads
  one register and visits only the flagged nodes); register specification "Interrupts";
  driver document "Interrupt service and error logs".
  Checks: with the interrupt agent stopped, random traffic while uncorrectable payload errors
  are injected (predicted by the error scoreboard) until at least two routers are hit; then
  ERR_GROUP bit r set exactly where ERR_STATUS of router r is nonzero, set at every hit
  router, zero above the router count; each flagged node read and cleared in turn by the
  driver's error-log read (the bits read written back): its bit falls, every other bit stays;
  ERR_GROUP and IRQ_STATUS zero at the end. Then the agent running through more injections:
  every call timed (NoC cycles, the driver's APB transfers through the crossing included), at
  least one call reading ERR_STATUS of fewer than N nodes. Then, the agent stopped, one
  injection and one service call (ERR_STATUS reads equal to the bits of ERR_GROUP), and one
  call visiting every node (``OriDrvLogAllNodes``: N reads). ``RESULT
  irq_service_group_cycles_hub``, ``irq_service_all_nodes_cycles_hub``,
  ``irq_service_agent_mean_cycles_hub``, ``irq_service_agent_max_cycles_hub``. The error
  scoreboard's end-of-test checks apply (every counter, every attribution, a record at every
  hit router).
  Not checked: the edge fabric (its top build is the expensive one).

``top_hub``
  Requirement: item 3 (up-down tables loaded at boot), items 7 to 9 and 11 on the sensor-hub
  fabric. The driver computes the tables from the configuration registers and the endpoint
  table, loads and verifies them (read-back and parity-error bit) in the bring-up; the bench
  compares each of the 128 entries with ``ori_model_table_entry`` (port compared where the
  model's entry is valid) and runs the driver's verification again. Then random traffic as in
  ``top_random_edge`` (150 per MI) from the MIs at routers 1, 2 and the AXI4-Lite MI at router
  5 to the AXI4-Lite SI at router 3 and the SIs at 6 and 7.
  Not checked: non-default tables under traffic.

``top_perf_edge``
  Requirement: the streaming target (at least 90 % data-channel utilization at the endpoint
  clock, one manager, 16-beat bursts, 8 outstanding, zero-wait subordinate) and the AXI-level
  zero-load latency of the architecture, section 7. MI at router 0 to SI at router 15:
  one single-beat read and one single-beat write on the idle fabric (``RESULT
  axi_read_latency``, ``axi_write_latency``, address handshake to response handshake, endpoint
  cycles; the requirements give no target); 64 reads of 16 beats, then 64 writes, 8
  outstanding: beats / cycles from the first to the last beat at the MI port (``RESULT
  stream_read_utilization``, ``stream_write_utilization``, target >= 90). The test fails when a
  figure misses its target.
  Not checked: head-flit latency in NoC cycles and the load figures (network bench).

``top_err_single_edge``, ``top_err_single_hub``
  Requirement: reliability unit "single-bit errors are corrected in place and counted";
  reliability specification "Error injection", "Error log node". Random traffic (600 per MI
  on the edge, 1,600 on the hub, by the tests' plusargs; random backpressure, subordinate
  latency 0 to 60 cycles) with next-flit single-bit header and payload injections every 150
  cycles on random links and VCs, armed through the driver. While fewer than 10 injections
  are armed when that traffic ends, further rounds of 50 random transactions per MI follow
  (at most 40). After the drain every injection still armed is chased: writes of the MI-SI
  pairs whose packets of its VC cross its link by the model's routes (request and W from MI
  to SI, B back), one at a time, each waited for and followed by a poll of INJ_CTRL, until
  it fired or four of them completed; a completed transaction whose packet of that VC
  crossed the link has taken a flit through it, so the injection must have fired.
  Checks: every transaction as predicted with its data intact (no error response accepted);
  every armed injection fired; every fired injection counted at the port that corrected it,
  in its class, and every other counter of every present port zero; no interrupt (corrected
  errors never capture, by the reliability specification, so the first error is not
  captured: the requirement's "the first captured with the model's syndrome" is checked for
  uncorrectable errors in the tests below); at least 10 injections fired (each arming takes
  the driver seven node writes through the status chain, which bounds the injection rate).
  Not checked: the syndrome of a corrected error (not captured, hence not readable).

``top_err_payload_edge``, ``top_err_payload_hub``
  Requirement: "an uncorrectable payload error poisons the packet, and the interface answers
  SLVERR"; "each router captures its first error"; error interrupt and service. W: the
  subordinate of SI s (router 8 edge, 6 hub) withholds WREADY; a 16-beat write W0 fills the
  SI's W buffer, a second one W1 waits in the network with its head and ``ni_depth - 1`` beats
  in the NI flit port's ejection buffer; a next-flit double-bit payload flip is armed on VC1 at
  router s's Local output, WREADY released. Checks: W0 OKAY, W1 SLVERR; the subordinate saw W1
  with WSTRB 0 on exactly beat ``ni_depth - 1`` and the manager's data and strobes elsewhere;
  ErrPlUncorr captured at router s, log port 5, VC1, with the predicted syndrome, SrcID the
  MI's router, DestID s, read by the interrupt service; counted once. R: the first MI keeps
  16-beat reads outstanding from every AXI4 SI, so R packets stream through its router's
  Local output, where a double-bit payload flip is armed on VC0; exactly one read affected:
  one beat SLVERR and the others OKAY with their data (flit was a beat), or SLVERR on every
  beat by the timeout (flit was an R head, unattributable); repeated up to six times until the
  beat case occurs; capture as predicted with the SrcID of the SI of the affected read.
  Every flip is armed through the driver at the injection site before the replay buffer
  (INJ_CTRL[4], reliability document): on the edge fabric, which ships with the link layer,
  the flit enters the link to the NI damaged, is marked by the sender and takes the egress
  error path at the NI ejection port (link document, "Errors that enter the link"); the error
  scoreboard asks the model's link pair for the injection (no link event, retry or replayed
  flit) and reads every link counter at the end. On the hub (no link layer) the site is the
  output link register, with the same events. ``top_err_payload_edge`` passes so (seed 1,
  78.3 CPU-s of run on the ``top_random_edge`` build: W1's beat 5 written with WSTRB 0, the R
  trial hit a beat, one SLVERR beat); ``top_err_payload_hub`` passes with the site bit set
  (11.0 CPU-s of run).
  Not checked: a poisoned strobe flit.

``top_err_header_edge``, ``top_err_header_hub``
  Requirement: "an uncorrectable header is discarded at that input, draining exactly to its
  tail"; the corner case "an uncorrectable header while the same input's previous packet is
  still leaving"; the AXI interface specification's resolution of a lost request (timeout).
  Background random traffic of the other MIs to the other SIs throughout. (A) Double-bit
  header flip on VC2 at the first MI's NI injection port, then read R1 and read R2 of another
  ID: R1's AR is discarded at the router's Local input, R2 right behind it completes OKAY
  with its data (the drain stopped at R1's tail), R1 is answered SLVERR by the MI timeout; the
  capture (log port 0, VC2, header syndrome of the mask) is the prediction. (B) The
  subordinate withholds WREADY and the MI (router 4 edge, 1 hub) sends 16-beat writes to it
  until a previous packet's flits sit in the router's Local input VC1 buffer (occupancy
  probe); a double-bit header flip is armed on VC1 at the MI's NI injection port; a single-beat
  write P2 and a 2-beat write P3 follow; WREADY released. Checks: every earlier write and P3
  OKAY with their data, P2 SLVERR (its W lost), capture as predicted, counted once, and the SI
  not fenced (NI_STATUS, NI_EVT_CNT sub_timeout 0). TIMEOUT_LIMIT 1024 ticks of 16 NoC cycles
  and SI_TIMEOUT_LIMIT 960 ticks, below TIMEOUT_LIMIT and above the WREADY stall of (B), as
  the integration guide requires; (B) measures its stall and fails when it reaches the SI's
  limit, where the SI would rightly take the subordinate for hung (``+top_si_limit=N`` sets
  another SI limit and skips that check).
  Both flips are armed at the injection site before the replay buffer (INJ_CTRL[4]), as in
  ``top_err_payload_*``: on the edge fabric the header enters the link from the NI damaged,
  is marked and is discarded and drained at the router's Local input, with no link event,
  retry or replayed flit (model's link pair, every link counter read at the end).
  ``top_err_header_edge`` passes so (seed 1, 97.7 CPU-s of run on the ``top_random_edge``
  build); ``top_err_header_hub`` passes with the site bit set (14.5 CPU-s of run, build
  670.8 CPU-s).
  Not checked: an uncorrectable header in the middle of a packet at the top level (router and
  NI benches).

``top_err_prelink_edge``
  Requirement: architecture, "Link layer with retry" (an error already in the flit when it
  enters the link reaches the error path, never a NACK loop that ends in a failed link); link
  document, "Errors that enter the link"; reliability document, injection site before the
  replay buffer. Edge fabric as shipped (link layer on), the ``top_random_edge`` build
  (``+top_test=top_err_prelink_edge``), no other traffic; manager 0 and the last AXI4 SI; the
  link is the first router output port 1 .. 4 on the model's route of the case's VC, so the
  damaged flit crosses a router-to-router link with retry. (H) A two-bit header flip on VC2
  before that link's replay buffer, then reads R1 and R2: R1 SLVERR by the MI timeout (its AR
  discarded at the receiving input), R2 OKAY; (P) a two-bit payload flip on VC0 on the R path,
  then a 16-beat read R3: R3 the only transaction with SLVERR, on one beat or on every beat
  (an R head that cannot be attributed). After each: the capture read by the interrupt service
  is the prediction (receiving router and port, VC, syndrome); the sender's retry and
  replayed-flit counters and the receiver's header and payload link-error counters (LINK_CNT)
  unchanged; LINK_FAILED and LINK_STATUS zero on every node, no link-layer record in any
  interrupt service; 8 further reads over the link OKAY. The error scoreboard's final check
  reads every error and link counter of the fabric. Result (``dv/run_test.sh
  top_err_prelink_edge``, seed 1): pass, 82.4 CPU-s of run on the shared build (built in
  1,351 CPU-s on a loaded machine); H on the link router 0 port 2 -> router 1 port 4, P on router 4
  port 3 -> router 0 port 1, where the damaged flit was R3's head (R3 answered SLVERR on all 16
  beats by the timeout): P armed before the read always hits the head, so the poisoned-beat
  case of the architecture is left to ``top_err_payload_*``.

``top_route_parity_hub``
  Requirement: item 3 "the tables are parity-protected"; route-table parity injection through
  the driver. The driver rewrites the entry (last SI, phase up) at the first MI's router with
  inverted parity; a read and a write to that SI are discarded at the router's Local input
  with ErrRoute and answered SLVERR by the MI timeout; the service reads the capture (kind
  route, port 0, VC2, SrcID and DestID); the driver restores the entry and verifies every
  table; a write and a read then complete OKAY.

``top_route_parity_sweep_hub`` (the build of ``top_hub``, ``+top_test=top_route_parity_hub +top_rp_sweep``)
  Requirement: as ``top_route_parity_hub``, at the other sites of the route class of the
  ``err_class`` cover point. Checks: after that test's round, one round per input port 0 .. 4
  and VC (VC2 for requests, VC0 for responses) at the first router where a model route
  (``ori_model_route``) of some MI-SI pair brings a head of that VC in on that port: the
  entry (that router, the packet's destination, the phase of that port by
  ``ori_model_in_phase``) corrupted through the driver, a read of the pair loses its AR or its
  R there and is answered SLVERR by the MI timeout, exactly one capture of kind route at that
  router, port and VC with the packet's source and destination, the entry restored and every
  table verified; then a read of every pair used completes OKAY. Sites that no route reaches
  are printed. ``RESULT route_sweep_sites``.
  Not checked: route errors of W packets on VC1 (the AW of the same write reaches the
  corrupted entry first at every hop).

``top_timeout_edge``, ``top_timeout_hub``
  Requirement: "a manager-interface timeout answers SLVERR and drops the late response"; the
  timeout interrupt; the corner case "a timeout in the cycle its late response arrives".
  TIMEOUT_LIMIT 500 ticks of one NoC cycle, SI_TIMEOUT_LIMIT 0 (off), through the driver: with
  the SI's limit below the MI's, as the integration guide requires, a subordinate slower than
  the MI's limit is fenced by its SI first and no MI timeout meets a subordinate's response.
  (1) The last SI's subordinate answers after 600 endpoint cycles (after the limit): a read
  and a write of the first MI are answered SLVERR (R with ``len + 1`` beats), the timeout
  interrupt is taken and serviced (record with the timeout flag at the MI's router), the late
  responses never reach the manager, NI_EVT_CNT reads 2 timeouts and 2 late drops, and the SI
  is not fenced. (2) Single-beat reads one at a time with the subordinate latency stepped
  across the boundary (16 endpoint cycles, then one endpoint cycle per read). Per read, from
  the probes' AR head leaving the MI (``inj``) and R head reaching it (``arr``), against the
  documented latencies (issue 3 cycles before the link word, the count at the limit one cycle
  after the limit-th tick, the expiry taken one cycle later: timeout at ``inj + limit - 1``;
  the head at the front of VC0 one cycle after it arrives): exactly one answer, OKAY with its
  data or SLVERR; the timeout pulse, when there is one, within one cycle of that expectation;
  OKAY required when the response arrived more than one cycle before it, the timeout when more
  than one cycle after; NI_EVT_CNT timeout and late_drop each up by one exactly when the read
  timed out. Over the sweep: both outcomes, every OKAY read's round trip below every timed-out
  read's, a timed-out read whose late response arrived within one cycle of its timeout pulse,
  and an OKAY read whose response arrived within two cycles of its expected timeout
  (``to_late`` is printed).
  Not checked: the subordinate's own late response with the SI's limit on (the SI answers
  first); writes at the boundary (the sweep uses reads).

``top_w_overtake_edge``, ``top_w_overtake_hub``
  Requirement: the corner case "W overtaking AW across VCs". The last AXI4 SI's subordinate
  answers after 150 to 200 cycles; every other MI sends 24 requests (mostly reads) to it, so
  its 16 reads fill and ARs back up on VC2; the last AXI4 MI writes 16-beat bursts to it.
  Checks: all data and responses; at least one W head reached the SI before its AW
  (``w_ahead``).

``top_saturate_hub``
  Requirement: the corner case "saturating all-to-all traffic on the hybrid under a
  forward-progress watchdog", on the whole ``ori_noc_hub``. Every MI keeps up to 16
  transactions outstanding to every SI, zero-wait subordinates, managers always ready, 1,500
  transactions per MI; the watchdog fails the test when no transaction completes for 5,000
  NoC cycles while some are open (``RESULT saturate_longest_gap``); all responses and bytes
  checked.

``top_err_soak_edge``, ``top_err_soak_hub``
  Requirement: the error soak: random single- and double-bit injections at a set rate under
  random traffic for at least 20,000 transactions. Random traffic of every MI to every SI,
  managers always valid and ready, subordinate latency 0 to 4 cycles (so that the run stays
  within the runner's time limit), 2 % DECERR, 2 % illegal bursts; a next-flit injection every
  300 cycles (at most four armed; header or payload; one bit 60 %, two bits 40 %); MI timeout
  1,024 ticks of 8 cycles; watchdog 20,000 cycles. Checks: no hang, no wrong data, every error response
  attributed to an uncorrectable injection on a link its packets cross, every fired
  uncorrectable injection explains exactly one transaction, every fired injection counted at
  its receiving router and port (injected = corrected + uncorrectable per router and port,
  every counter read through the driver), every capture a prediction (``RESULT
  top_err_soak_edge_transactions``, ``RESULT top_err_soak_hub_transactions``, target >=
  20,000). With the link layer on (``cfg.link_retry``) an uncorrectable injection must end in
  a replay instead: no error response and no timeout may follow from it, and the link
  counters are checked against the model as in ``top_link_soak_edge``. Run on the edge fabric
  with the link layer (seed 1): passed, 20,000 transactions, 38 injections fired, the 16
  uncorrectable ones replayed (32 predicted link events checked, 16 link-log records), 175
  CPU-s. ``top_err_soak_hub`` after the attribution became a
  matching (``dv/run_test.sh``, as ``make test`` runs it; seed 1, and seeds 101 and 102 on the
  same simulator): passed, 20,001 transactions each; 62, 47 and 56 error responses attributed
  to as many fired uncorrectable injections; 3, 1 and 3 overflow records after a released
  capture.

AXI5 poison and data check (architecture, "AXI5 poison and data check"; AXI network
interface and SI documents, "AXI5 poison and data check"). The AXI agents carry the AXI5
fields on every port (``ori_axi_if``: ``w_poison``, ``w_datachk``, ``r_poison``,
``r_datachk``, ``aw_addrchk``, ``ar_addrchk``); which ports have the extensions comes from the
reference model (``ori_model_axi5_on``: the edge fabric's AXI4 interfaces, nothing on the
hub), and the environment fails when a configuration constant (``Cfg.axi5``) disagrees. At an
AXI5 port the manager agent drives WPOISON per beat on request and WDATACHK and AxADDRCHK as
the model's odd parity of every lane and address byte, with the check bits a test chooses
flipped (on every port, so that a port without the extensions can be shown to ignore them);
the subordinate agent drives RDATACHK likewise, RPOISON or a flipped RDATACHK bit on
the beats a test chooses (one read per request), and records WPOISON. The monitors check, in
every cycle whose valid is high, the check bits that the fabric drives on every lane whatever
the strobes: RDATACHK at the MIs, WDATACHK, AWADDRCHK and ARADDRCHK at the SIs (``AXI5 ...
cycles of check bits checked`` at the end of every top-level test; a wrong bit fails the test).
Ports without the extensions are not checked. The end-to-end scoreboard predicts every
transaction's beats from the model (``ori_model_axi5_w_beat``, ``_bresp``, ``_r_beat``,
``_addr_slverr``): RRESP per beat, RPOISON on exactly the predicted beats at an AXI5 MI (none
without an injection), WPOISON on exactly the predicted beats at an AXI5 SI (none without an
injection), the WSTRB 0 beats and B SLVERR of a poisoned write to an AXI4-Lite SI, and SLVERR
from the MI, with no transfer at any SI, for a failed address check. The error scoreboard
predicts ``data_chk`` (one per beat with a failed lane: at the MI for WDATACHK, also of local
writes, at the SI for RDATACHK), ``addr_chk`` (one per request at the MI) and ``poison_rsp``
(one per packet with a poisoned beat, so between one per transaction and one per poisoned
beat), accepts an NI capture of these events only at a node where one is predicted, and at
the end reads NI_EVT_CNT 8 and 9 of every node with an endpoint through the driver
(``ori_noc_ni_evt_count``), which must equal the prediction. These tests share the edge and
hub top-level builds and differ in plusargs only. The model itself is checked by
``ori_model_axi5_selftest`` (``make model``): the endpoints with the extensions, the parity of
known bytes and every combination of the per-beat inputs against the rules of the
specification as written out by hand (474 checks, all passing).

``axi5_agent_selfcheck``
  Requirement: the checks of the AXI5 tests below must be able to fail. The manager and the
  subordinate agent back to back on one ``ori_axi_if`` with no design between them (64-bit
  data, 32-bit addresses), two monitors as at an SI and at an MI. Checks: 200 random bursts
  without injection give no wrong check bit and no poison; a flipped WDATACHK bit of each of
  the 8 lanes, a flipped RDATACHK bit (from the subordinate) of each lane and a flipped
  AWADDRCHK and ARADDRCHK bit of each of the 4 address bytes each make exactly one wrong cycle
  at the monitor that watches that channel and none at the other; WPOISON on two beats of a
  write and RPOISON on two beats of a read are recorded on exactly those beats. Figure:
  ``RESULT axi5_agent_selfcheck_injections`` (24). Result (seed 1, ``dv/run_test.sh``):
  passed, build 40.7 CPU-s, run 0.1 CPU-s.

``top_axi5_poison_edge``
  Requirement: architecture, "AXI5 poison and data check" (MI: a poisoned R beat leaves as
  RPOISON with RRESP as received; SI: a poisoned W beat is written with WPOISON and its data,
  the B the subordinate's; without the extensions WSTRB 0 and SLVERR). Directed: WPOISON on
  beats 3 and 9 of a 16-beat write of MI 0 to the first AXI5 SI: the subordinate sees WPOISON
  on exactly those beats with the manager's data and strobes on every beat, B OKAY; WPOISON on
  beat 1 of a 4-beat write to the first AXI4-Lite SI: that beat's single transfer has WSTRB 0,
  the others the manager's strobes, B SLVERR; RPOISON from the AXI5 subordinate on beats 0 and
  7 of an 8-beat read: RPOISON on exactly those beats at the manager, RRESP OKAY on every beat,
  data as the subordinate sent it. Then random traffic of every MI to every SI (60
  transactions per MI) with WPOISON (random beats) or subordinate RPOISON (random beats) on 20
  % of the requests, every one predicted by the scoreboard. ``poison_rsp`` of every node in its
  predicted range (nothing else poisons a beat on the edge fabric, whose link layer replays
  uncorrectable flits).

``top_axi5_chk_edge``
  Requirement: architecture, "AXI5 poison and data check" (a failed data check poisons the beat
  and is an error event, counted and captured; a failed address check is answered SLVERR
  locally, never enters the network, and is logged). Directed, MI 0 and the first AXI5 SI: a
  flipped WDATACHK bit of each byte lane (lane ``l`` on beat ``l mod 4`` of a 4-beat write):
  WPOISON on that beat at the subordinate, B OKAY, one ``data_chk`` at the MI per write; a
  flipped RDATACHK bit of each byte lane driven by the subordinate: RPOISON on that beat at the
  manager, RRESP OKAY, one ``data_chk`` at the SI per read; a flipped AWADDRCHK and ARADDRCHK
  bit of each address byte: B SLVERR, ``len + 1`` R beats SLVERR, no request reaches any
  subordinate (monitor counts), one ``addr_chk`` at the MI per request. Then random traffic of
  every MI with one of the five injections (WPOISON, WDATACHK, AxADDRCHK, RPOISON, RDATACHK;
  WPOISON and WDATACHK also on DECERR and illegal writes, whose beats the MI checks and counts
  too) on 10 % of the requests. Checks besides the scoreboards': the interrupt service read a
  capture of each class (``data_chk`` at an MI, at an SI, ``addr_chk``).

``top_axi5_off_hub``
  Requirement: architecture, "AXI5 poison and data check" (AXI4-Lite interfaces and the hub keep
  today's behaviour). The agents of the hub's AXI4 ports drive WPOISON, wrong WDATACHK,
  AxADDRCHK and RDATACHK and RPOISON anyway (the agents drive the AXI5 fields on every port):
  every response OKAY with its data
  and no event, as the hub's interfaces have no extensions; then the cases of
  ``top_err_payload_hub`` (a double-bit payload injection poisons a W beat: written with WSTRB
  0, B SLVERR; an R beat: RRESP SLVERR) on the same build.

``top_err_soak_edge`` runs with the AXI5 extensions on at every AXI4 interface of the edge
fabric: every check bit the fabric drives at those ports is checked in every valid cycle, and
no poison, ``data_chk`` or ``addr_chk`` may appear (no injection of the agents there).

Status of the AXI5 tests (seed 1, ``dv/run_test.sh``, on the AXI5 RTL of this release, last
on the sources of the branch's final commit; builds of 1,303 CPU-s for the edge fabric and
678 CPU-s for the hub on a loaded machine, shared by every top-level test of the fabric):
``top_axi5_poison_edge`` passed (run 49.8 CPU-s; 279 poisoned beats predicted and seen at
the subordinates and managers, 38 WPOISON and 37 RPOISON injections in the random phase,
``poison_rsp`` within its predicted range at every node; its first run failed on two faults
of the bench, since fixed: the test compared the subordinate's data beyond the 64-bit data
width, and the error scoreboard rejected an overflow-only record of an AXI5 node);
``top_axi5_chk_edge`` passed (run 51.9 CPU-s; 65 ``data_chk`` and ``addr_chk`` events counted
as predicted, captures read: 3 WDATACHK, 4 RDATACHK, 5 address check; 64 poisoned beats
predicted and seen; 3,752 cycles of check bits checked, none wrong); ``top_axi5_off_hub``
passed (run 20.8 CPU-s; 8 requests with the AXI5 fields driven, all OKAY; the payload cases
as in ``top_err_payload_hub``); ``top_err_soak_edge`` passed with the extensions on (run 227.9
CPU-s; 20,000 transactions, 161,682 cycles of check bits checked, none wrong, no AXI5 event).
On the same builds ``top_random_edge`` (192.8 CPU-s, 12,443 cycles checked),
``top_reset_edge`` (233.1 CPU-s, 50,627), ``top_timeout_edge`` (60.1 CPU-s), ``top_hub``
(20.4 CPU-s) and ``top_err_payload_hub`` (10.3 CPU-s) passed.
Not checked by these tests: an R beat that the subordinate answers with an error response
and RPOISON (the scoreboard requires OKAY from the subordinates); a poisoned head or strobe
flit with the extensions on (the edge fabric's link layer replays every uncorrectable flit);
a failed address check together with a failed data check or a decode miss on the same request;
AW and AR failing their address checks in the same cycle at one MI (possible in the random
phase, not confirmed); ``poison_rsp`` exactly (one per R packet; how the SI packs a burst
with poisoned beats is not modelled, so a range is checked). The WPOISON predictions of one
SI address are matched to its transfers in send order, which holds for the writes of one
manager and AXI ID (the windows of the traffic keep them apart otherwise).

NI unit benches on the AXI5 RTL (seed 1, ``dv/run_test.sh``, builds shared per bench). Before
their update, ``mi_random_edge`` failed (an OKAY beat that arrived poisoned expected as SLVERR)
and ``si_random_edge`` failed (a poisoned W beat expected with WSTRB 0 and B SLVERR), both
expectations of the interfaces without the extensions. After it (rows of the MI, SI and
end-to-end benches above) these passed: ``mi_random_edge`` (127 R beats checked with RPOISON,
21,542 cycles of RDATACHK checked, none wrong), ``mi_directed_edge``, ``mi_lost_rsp_edge``,
``mi_pages_edge``, ``mi_quiesce_edge``, ``mi_region_edge``, ``mi_rready_edge``,
``mi_split_r_edge``, ``mi_stray_edge``, ``mi_stream_edge``, ``mi_timeout_edge``,
``mi_timeout_off_edge``, ``mi_wlast_edge`` (these twelve on the bench before the RPOISON
count was added, otherwise the same checks), ``mi_reset_edge``, ``mi_net_directed_edge``,
``mi_net_random_edge``, ``mi_net_reset_edge``, ``mi_net_rready_edge``, ``mi_net_stream_edge``,
every ``si_*_edge`` test, ``si_lite_edge`` (on the bench before a truncating tail that
carries a whole beat was taken as a poisoned beat, a change that does not alter the
expectations of an AXI4-Lite SI), ``si_ctrl_events``, ``cdc_axi_mi``,
``cdc_axi_si``, ``e2e_random_edge``, ``e2e_fence_edge``, ``e2e_lite_edge``,
``e2e_timeout_edge``, ``ni_eject_edge``, ``ni_eject_errors_edge``, ``ni_inject_edge`` and
``ni_link_rx_edge_dst``; of the hub tests ``mi_directed_hub``, ``mi_lost_rsp_hub``,
``mi_pages_hub``, ``mi_split_r_hub``, ``mi_timeout_hub``, ``si_random_hub``,
``si_order_full_hub`` and ``si_pairing_hub``. No fault of the RTL was found by them. Not run
on the updated benches when this was written (the session ended first): ``mi_random_hub``,
``mi_lite_directed_hub``, ``mi_lite_pages_hub``, ``mi_lite_random_hub``, ``e2e_random_hub``,
``ni_eject_hub``, ``ni_eject_errors_hub``, ``ni_inject_hub``, ``ni_link_rx_hub_nodst``.
Not checked by these benches: RPOISON of a timeout answer at the MI (the timeout check looks at
RRESP only); WPOISON at the subordinates of the end-to-end bench (nothing is poisoned there;
only RPOISON 0 at the managers is checked), whose number of cycles of check bits checked is
not printed (a monitor that saw traffic and checked nothing fails the test); the SI bench does
not print how many beats it checked with WPOISON.

Results of the top-level error tests (seed 1, ``dv/run_test.sh``, on main before the network
interfaces' redesign and before the router hooks were merged; the edge, edge YX and soak runs
were not completed when this was written): ``top_hub``, ``top_err_payload_hub``,
``top_route_parity_hub``, ``top_timeout_hub`` pass with the driver's functions;
``top_w_overtake_hub``, ``top_saturate_hub`` (longest gap 45 cycles) and
``top_err_single_hub`` (22 injections fired) passed with the environment's earlier own service
and injection code; ``top_err_header_hub`` fails: after R1's request is lost and R1 times out,
the next write of that MI (another AXI ID) gets the freed tag while the tag's pending drop is
still armed, and its B is dropped as the late response, so that write times out too (known-
issues list; the redesigned MI tells responses apart by slot and epoch).

Top level: link layer with retry
--------------------------------

Tests of the link document and the reliability specification, "Link-layer log", on the whole
``ori_noc_edge`` with ``link_retry = 1`` in the top-level bench above, every register access
through the fabric's C driver over DPI (the link-layer log's registers through the driver's
node access, ``ori_noc_node_read`` and ``_write``, at the offsets and fields of the
specification). The three tests share the build of the other edge top-level tests and differ
in plusargs only. What an injection adds to the link-layer log comes from the reference
model's link pair (``ori_top_link_pred``): the model runs the same injection, same kind and
same mask, in isolation on one link of the fabric's configuration (flits of one VC streaming
at full rate, the arm set as the node sets it, the link run until it settled), and its totals
are the prediction of that injection (control-check, sequence, header and payload events at
the receiver, backward-word events and failures at the sender, replays started). The number
of flits sent again depends on what else the link carried when the replay started, so it is
checked against a range: at least the replays started and at most ``LinkReplayDepth`` (4)
times that. The error scoreboard (``ori_top_err_sb``) sums the predictions per node and log
port; at the end every link counter of every present port and LINK_FAILED of every node are
read through the driver and compared.

Status (seed 1, ``make test TESTS=...``, after the fix of the link-layer log's LINK_INJ_*
decode that these tests found: the injection blocks were decoded at node offset 0xF00 + 16p
instead of 0xD00 + 16p): ``top_link_regs_edge``, ``top_link_soak_edge`` and
``top_link_stuck_edge`` pass (runs of 56.6, 68.5 and 39.1 CPU-s on one edge top-level
simulator built in 913 CPU-s), as do ``top_err_soak_edge`` (146.8 CPU-s) and
``network_perf_edge_retry_err`` (31.4 CPU-s).

``top_link_soak_edge``
  Requirement: architecture, "Link layer with retry" (an uncorrectable error on a link ends in
  a replay, not in a poisoned or lost packet; control words and backward words are checked);
  link document, "Receiver", "Sender", "Lost NACK", "Cumulative credits". The error soak
  (``ori_top_err_soak_test``, the machinery of ``top_err_soak_edge``) with
  ``+top_link_pct=50``: random traffic of every MI to every SI (2 % DECERR, 2 % illegal
  bursts), 600 transactions per MI, an injection every 100 NoC cycles (at most four armed,
  one per link): half of them flit injections (header or payload, one bit 60 %, two bits
  40 %), half single-bit control-wire injections of the link-layer log, in turn on the forward
  control codeword of the next flit word of a link that carries flits (valid, sequence,
  generation and check bits) and on the next backward word of a link's receiver (cumulative
  credits, the ACK or NACK sequence number, the NACK and generation bits, check bits); the
  reuse gap keeps two injections off one link for 3,000 cycles. Checks: no transaction ends in
  an error response that the model does not predict (DECERR, illegal bursts), none in SLVERR
  or a timeout because of an injection (no timeout is expected); every response, beat and
  byte checked (each packet delivered once and in order: a lost, duplicated or reordered flit
  shows as wrong data, a wrong beat count or a wrong order per ID at the scoreboard); single-
  bit flit errors counted as corrected at their receiving port (ERR_CNT), uncorrectable ones
  at no ERR_CNT; every link counter equal to the model's predictions; every interrupt
  service's link-log record at a node where a fired injection reports its event; no link
  failed.
  Not checked: errors of two or more bits in a control word; two errors on one link within a
  replay (the reuse gap keeps them apart; the link-pair bench covers them); the LINK_CAP
  fields of the service's records (the driver's DPI way gives the records' LINK_STATUS only;
  ``top_link_regs_edge`` checks LINK_CAP); the number of flits sent again exactly.

``top_link_stuck_edge``
  Requirement: link document, "Link failure"; architecture, "Link layer with retry" (a link
  that fails a bounded number of replays in a row is reported failed: event, error log,
  interrupt). The link from router 5 East to router 6 (``+top_stuck_router``,
  ``+top_stuck_port``): every (MI, SI) pair whose request, write or response packets cross it
  (model routes) is left out of the traffic; the other pairs run random traffic, 40
  transactions per MI. With the error interrupt disabled, a backward-word injection with the
  every bit is armed at the link's receiver (one random bit of the backward codeword).
  Checks: the sender's LINK_STATUS shows failed and captured (polled through the driver),
  LINK_FAILED the sender's log port, LINK_CAP kind ``LinkErrBwd``, the sender's log port,
  expected sequence number 0 and received number the mask's bits of the sequence field (the
  link has carried no flit), at least ``LinkRetryLimit - 1`` backward-word errors counted,
  ERR_STATUS.link and the ERR_GROUP bit set, the receiver's LINK_STATUS zero; the model's link
  pair, run with the same stuck word, reports ``LinkErrFail`` too. Then the injection is
  disarmed and the error interrupt enabled: the driver's service reads the node's link log
  (a record with the failed bit) and clears it, LINK_FAILED stays set. The traffic of the
  other pairs completes without error response or timeout; last, 10 transactions per MI of
  the pairs that cross the link complete too (a failed link keeps carrying traffic once its
  backward path works).
  Not checked: a forward path stuck in every cycle (the failure by replays without progress,
  ``rcnt``; covered on the link-pair bench by ``link_retry_fail_*``); transactions stalled
  behind a dead link and answered by the MI timeout.

``top_link_regs_edge``
  Requirement: reliability specification, "Link-layer log" (registers, capture, counters,
  write-1-to-clear, injection registers); link document, "Receiver" (events and their sequence
  numbers). With the error interrupt disabled: reset state of every node (LINK_STATUS,
  LINK_FAILED, LINK_CAP, every counter zero); LINK_INJ_FWD and _BWD store all 32 bits,
  LINK_INJ_CTRL its every bits; an absent port's registers read zero after a write; unmapped
  offsets and a write to LINK_FAILED answer an error. On the link from router 0 East to
  router 1 (``+top_link_router``, ``+top_link_port``), which has carried no flit: a single-bit
  forward control-word injection and one write across it: the receiver captures
  ``LinkErrCtrl`` at its log port with expected and received sequence numbers 0, ERR_STATUS
  reads the link bit only, ERR_GROUP has the node, one control-check error counted, one
  replay started at the sender, the write completes OKAY. Write-1-to-clear: writing 0 or the
  overflow bit leaves the capture, LINK_CLEAR zeroes the node's counters and leaves
  LINK_STATUS, writing captured releases LINK_CAP and clears ERR_STATUS.link. A backward-word
  injection of one bit of the sequence field, armed while the link is idle: the sender
  captures ``LinkErrBwd`` at its log port, the received number being the expected one with
  that bit flipped. A two-bit payload injection (flit injection) on a read's request: the
  receiver captures ``LinkErrPl`` with received = expected, and the read completes OKAY with
  its data. The base test's end compares every error and link counter with the model.
  Not checked: LINK_STATUS.counter overflow (65,535 events); overflow between two ports of
  one node in one cycle.

``network_perf_edge_retry_err``
  Requirement: the figures of ``network_perf_edge`` with the link layer on under errors: one
  uncorrectable error per 1,000 flits on every link (reported, no target). Network bench
  configuration 4 with ``+NET_INJ_PER=1000`` (``ori_net_err_inj``): per sending port (every
  router output port and NI injection port) a next-flit flit injection of two random bits of
  the header or the payload codeword of a random VC is armed after a gap of 500 to 1,500
  flits that left the port, and held until it fired. The zero-load head pass runs without
  errors; every load point, the zero-load reference at 0.01 included, with them. Checks:
  every packet delivered once, in order and unchanged (the bench's scoreboard), credit
  balances zero after every drain (flits sent again from the replay buffer are not counted as
  sent), per sending port as many replays started as injections fired and at least as many
  flits sent again, at the receivers as many header and payload events as injected of each,
  no other link-layer event. ``RESULT link_err_avg_latency_0p1``,
  ``link_err_saturation_throughput``, ``link_err_zero_load_reference`` and
  ``link_error_rate_per_1000_flits`` (the rate as injected).
  Not checked: control-wire errors on this bench (no link-layer log here); the figures
  against targets (the requirements give none under errors).

Top level: bring-up and power hooks
-----------------------------------

Tests of requirements item 14 in the top-level bench above, all register access through the
fabric's C driver over DPI (driver document, "Counters" and "Quiesce and NI status"; ``CTRL``
through ``ori_noc_ctrl_set``), in ``ori_top_hooks``. The bench binds ``ori_top_gate_probe``
into every ``ori_tech_clkgate`` (rising edges of the input and the gated clock, input edges
with the test enable low) and ``ori_top_rst_probe`` into every ``ori_rst_sync`` (output
against pin reset on request), with their totals in ``ori_top_hook_probe_pkg``; the bench
drives ``scan_mode_i``, ``scan_en_i`` and every endpoint's ``qreq_i`` and sees ``qack_o``
(``ori_top_ctl_if``). The tests of one configuration share the configuration's build.
Status when this section was written: the eight tests below elaborate on both configurations
(Verilator lint of their ``test.f``) but none has run to completion yet (the first top-level
build was stopped by the machine running out of memory); their results are open in the
known-issues list.

``top_counters_edge``, ``top_counters_hub``
  Requirement: item 14, performance counters; register specification, "Performance
  counters"; the reference placement. Counters cleared; then, one transaction at a time, 6
  bursts from each manager to each subordinate of the placement (edge: managers at routers 0
  and 1, subordinates at 15 and 8; hub: managers at 1 and 5, subordinates at 7 and 3), reads
  and writes with random shapes and strobes. Every packet of every transaction goes into the
  counter model (``ori_model_cnt_add``: AW or AR on VC2 of ``ori_model_axi_req_flits``, W on
  VC1 of ``ori_model_axi_w_flits`` with the partial flag from the strobes, B of one flit or R
  of ``ori_model_axi_r_flits`` on VC0), which routes it. Counters frozen, then read: every
  router's ``PORT_FLITS`` of every port and every NI's ``NI_INJ_FLITS`` and ``NI_EJ_FLITS``
  per class equal the model; every port's busy and stall pass ``ori_model_cnt_check`` for
  the counted window (an upper bound on it: the cycles from the clear to the freeze); every
  MI's ``MI_RD_COUNT`` and ``MI_WR_COUNT`` equal the transactions it completed, its latency
  sums and maxima (NoC cycles at the MI) agree with the scoreboard's own latencies at the
  manager (endpoint cycles) times 1.25, within 2 cycles above and 24 cycles per transaction
  below (the two crossings). Then under random traffic from every MI: a frozen snapshot of
  the counters of the present ports and the NI of some routers (four on the hub, one on the
  edge, by ``+top_cnt_snap`` in the test's plusargs; routers spread over the fabric) reads the
  same twice, grows after the unfreeze (with at least one counter of every kind grown: busy,
  flits, stall, NI injected, NI ejected), reads zero after a clear while frozen and stays
  zero, and holds with ``CNT_CTRL.enable`` clear. Every counter read is a status-chain access
  of about 175 NoC cycles, and a simulated cycle costs more the more transactions the bench
  handles, so that traffic is light: at most four transactions queued or outstanding per
  MI, subordinates ready in 20 % of the cycles (their backing up makes the ports stall),
  1,000 NoC cycles between two snapshots (500 on the edge). Each phase prints a ``PROGRESS``
  line with the simulation time, the NoC cycle and the wall-clock time.
  Not checked: saturation (``cnt_sat_edge_r5``, counter-node bench); busy and stall against
  exact values (router level, ``router_perf_*``); the snapshot's consistency across all routers
  under traffic; on the edge, freeze, clear and enable at more than one router.

``top_quiesce_edge``, ``top_quiesce_hub``
  Requirement: item 14, quiesce; the corner case "quiesce of an endpoint with bursts in
  flight"; AXI interface documents, "Quiesce"; register specification, "Quiesce". Each side
  twice, by the ``qreq_i`` pin (acknowledge on ``qack_o``) and by ``QUIESCE_REQ`` through the
  driver (acknowledge in ``QUIESCE_ACK``, then on the pin), with random traffic and random
  backpressure from the other managers all along. MI side (edge router 2, hub router 1): 16-beat
  bursts to every SI, subordinates 150 to 300 cycles slow, until four are accepted and
  unanswered; request; two more bursts queued at the manager; the queued bursts are not accepted
  (fence) while requested and acknowledged; at the acknowledge every burst accepted at the port
  is answered at the manager; ``NI_STATUS`` shows request and acknowledge; endpoint reset while
  acknowledged; release, acknowledge falls, the queued bursts and four more complete. SI side
  (edge router 9, hub router 6; the other managers send to the other SIs): four bursts from
  two managers accepted by a subordinate that answers after 300 to 500 cycles; request; four
  requests sent after it (one with the ID of a burst still at the subordinate) and four sent
  while acknowledged are predicted SLVERR without a subordinate transfer (the scoreboard's
  transfer count fails on a fenced request that reaches the subordinate); at the acknowledge
  the subordinate holds nothing (no AW waiting for beats, W beat, B or R burst taken and not
  answered), and no AW, W or AR handshake reaches it in the 200 NoC cycles between the
  acknowledge and the endpoint reset (so nothing was left in the crossing); endpoint reset while acknowledged; ``NI_FENCED_CNT`` grows by
  exactly the requests answered; after the release the bursts written before the quiesce are
  read back and random traffic to the SI resumes. The scoreboard sees every transaction answered
  exactly once with the predicted response and data.
  Not checked: a quiesce that ends in an MI timeout or an SI fence; a manager that withholds W
  data or ready (keeps the quiesce from completing, by the specification); the AXI4-Lite SI.

``top_gating_edge``, ``top_gating_hub``
  Requirement: item 14, clock-gate enables on idle routers (and NIs); integration guide,
  "Clock gating". ``CTRL`` reads 0x3 after reset; one gate per router and NI (probe count);
  random traffic from every MI with random backpressure and gating on (scoreboard clean, edges
  suppressed); 3,000 idle cycles: every router's ``GATED_CYCLES`` grows by at least 2,000 and
  the gates suppress at least 2,000 edges each on average; ``CTRL.clkgate_en`` cleared: no
  router's ``GATED_CYCLES`` moves and no edge is suppressed through idle and traffic; set
  again: traffic checked again, gating resumes.
  Not checked: zero-load latency with gating on at the top (network bench,
  ``network_gating_edge``); which NI gate suppressed which edge (totals only).

``top_scan_edge``, ``top_scan_hub``
  Requirement: item 14, scan controls; integration guide, "Scan". Functional mode, idle: edges
  suppressed (the probes see gating). ``scan_mode_i`` high: idle and random traffic, no edge
  suppressed, the test enable of every gate high at every edge, no ``GATED_CYCLES`` movement.
  Every pin reset asserted and then released between clock edges in scan mode: every reset
  synchronizer (``2 + 4 * endpoints`` of them, probe count) equals its pin at once, low and then
  high; the same release in functional mode leaves every synchronizer low at that instant (two
  edges of synchronization). Then bring-up again, ``scan_en_i`` alone high: no edge suppressed;
  random traffic in functional mode checked by the scoreboard.
  Not checked: scan shifting (no scan chain is inserted by this repository); the data
  synchronizers' reset in scan mode beyond their domains' reset synchronizers.

Manager interface (MI)
----------------------

Benches ``dv/tb/mi/tb.sv`` (unit, top ``tb``, parameters ``CfgSel``, ``NodeId``, ``Lite``) and
``dv/tb/mi/tb_net.sv`` (in the network, parameter ``BgMask`` or plusarg ``+mi_bg_mask=HEX``
besides), plusarg ``+mi_test=NAME``
(``ori_mi_runner`` lists the names). Both benches instantiate the shared harness of the NI
agent (``dv/agents/ni``): ``ori_ni_node`` with ``IsMi`` 1 (the MI, the AXI adapter from the manager agent,
``ori_axi_checker`` on its AXI port with the burst-legality and WLAST rules off, since the tests
break them on purpose, and the injection hold rule of the flit port), ``ori_ni_ctl_if`` (reset,
the timeout timebase, a one-cycle tick every ``prescale + 1`` cycles with the limit in ticks,
1000 ticks of 64 cycles unless a test sets another; quiesce request; node register port; every
``ni_evt_t`` pulse counted) and, in the network bench, ``ori_ni_fabric`` (``ori_network`` and a
flit port per endpoint). Unit bench: an SI-side emulator (``ori_mi_si_emu``) on the MI's class
channels through ``ori_ni_if``, standing for every destination, decodes request and W packets and
answers with B and R packets, all in the layouts of the AXI network interface specification,
"Packet layouts", written for the bench in ``ori_ni_layout`` (request 71 bits with slot and
epoch, checked against the model's ``ori_model_axi_req_flits``). Network bench: the MI at router
1 of the edge fabric with an emulator behind the flit port of every SI router, and a background
agent (``ori_mi_bg_traffic``: ``ori_ni_source`` and ``ori_ni_sink``) at every other MI router and
at each router set in ``BgMask`` (``+mi_bg_mask``); background packets go only between background endpoints.
Expected values: the destination, local SLVERR (illegal burst) or DECERR (miss) of each request
from the reference model (``ori_model_axi_expect``); write packet contents from what the manager
agent sent; B and R responses from what the emulator sent; response matching from the model's
MI tracker (``ori_model_axi_mi_*``, model document "AXI network interfaces"): every response
head that reaches the MI is given to it, and it says whether the MI must drop it (late or
stale), which older slots of its tag it proves lost (answered SLVERR at once), how many SLVERR
beats precede a packet with ``last`` after a lost packet, and which epoch a reused slot must
carry. The scoreboard (``ori_mi_scoreboard``) checks request packets (per direction and
destination in acceptance order, every AXI field, destination node, no bits above the fields),
the slot (never one an open transaction holds) and epoch (the model's: unchanged after a normal
completion, advanced by one after a timeout or a declared loss; either where a response came in
the cycle of its timeout), the tag rules, that a request enters the network only after earlier
same-ID transactions to other destinations were answered, W packets (per destination in AW
order, tag, slot and epoch of their AW, ``beats_m1 = len``, ``partial`` exactly when some strobe
is zero, strobe flits, data of enabled bytes, WUSER of the first beat), the responses at the AXI
port (B; R beats: those of the packets the emulator sent, in arrival order with the model's
padding, then SLVERR up to ``len + 1``; RLAST on beat ``len + 1``; order per ID), at most
``Cfg.mi_outstanding`` network transactions in flight, and (``ori_mi_runner``) that the
``proto_err`` and ``decerr`` pulses count the local SLVERR plus WLAST-mismatch transactions and
the DECERR transactions and, where a test expects no loss, that ``discard``, ``timeout``,
``late_drop`` and ``lost_rsp`` never pulse. A timeout answer is checked for SLVERR and, in the
timeout test, for its window after the request packet. A test passes only without any
scoreboard mismatch, agent protocol error or failed assertion.

``mi_random_edge``, ``mi_random_hub`` (MI at router 1), ``mi_lite_random_hub`` (AXI4-Lite MI at router 5)
  Requirement: item 8 (address regions and DECERR, VC mapping, outstanding table, same-ID stall),
  the reliability items "uncorrectable payload error poisons the packet, the interface answers
  SLVERR"; specification "Address decode", "Burst legality", "Outstanding table and tags",
  "Response identification", "Write path", "Read path", "AXI4-Lite MI".
  Checks: 3,000 random transactions: about 76 % legal bursts of every length 1..16, type, size and
  strobe pattern into the low and high 64 KiB of every mapped region, 10 % unmapped (DECERR), 8 %
  illegal (SLVERR, nothing enters the network), 6 % writes with WLAST early or late (B SLVERR);
  IDs 0..31, up to 24 transactions offered, W beats before their AW; 70 % valid and ready on
  every AXI and flit channel; the emulator answers out of order across tags after 0..40 cycles
  with 10 % error responses, 5 % poisoned R beats, 10 % RRESP changes inside a burst, 5 %
  truncated final R packets; every request's slot and epoch against the model.
  Poisoned R beats (architecture, "AXI5 poison and data check"; expected values from the AXI5
  model, ``ori_model_axi5_r_beat``): at an MI with the extensions (``mi_*_edge``, MI at router
  0) a beat that arrives poisoned (also the beat of a truncating tail) is expected with RPOISON,
  its data and RRESP as received; beats missing after a truncation, pad beats and local answers
  stay SLVERR without RPOISON; at an MI without them (``mi_*_hub``, AXI4-Lite) SLVERR as
  before. RPOISON is checked on every beat of every test of this bench (also ``mi_net_*``), and
  at an AXI5 MI the monitor checks RDATACHK on every R beat (``axi5: RDATACHK checked in N
  cycles ...; M R beats with RPOISON``; a wrong bit fails the test, and so does a random test
  with poisoned beats injected and none checked with RPOISON).
  Not checked: poisoned B flits and lost responses (``mi_lost_rsp_*``, ``mi_timeout_*``);
  node-register reprogramming of the regions; AxREADY low during a same-ID stall.

``mi_directed_edge``, ``mi_directed_hub`` (MI at router 2), ``mi_lite_directed_hub``
  Requirement: as above, directed.
  Checks: every legal burst shape written and read; single-beat accesses at ``base - 1``,
  ``base``, ``limit`` and ``limit + 1`` of every region; 40 illegal bursts; the same-ID stall
  toward a second destination; a DECERR held behind an unanswered same-ID transaction; exactly
  ``Cfg.mi_outstanding`` requests enter the network with every response held (``RESULT
  mi_edge_outstanding_max``, target 16); a burst's W beats all accepted before its AW.

``mi_lost_rsp_edge`` (MI at router 0), ``mi_lost_rsp_hub`` (MI at router 2)
  Requirement: item 1 of the interface redesign (per-transaction response identification, loss
  detection); specification "Response identification".
  Checks: for writes (lost B) and reads (lost R), two and three same-ID transactions to one
  destination outstanding at once (responses held until every request packet is out), with the
  oldest of two lost, the two oldest of three lost, the middle one of three lost, the oldest of
  three lost: each lost one answered SLVERR (a B, or ``len + 1`` SLVERR beats with RLAST) within
  2,500 cycles (the timeout is 64,000 cycles), before the younger ones, in AXI order; every other
  one gets its own response and data; one ``lost_rsp`` per lost transaction, no ``timeout``,
  ``late_drop`` or ``discard``; the ``lost_rsp`` count equals the model's declared losses; the
  next transaction of the ID reuses the slots with the next epoch and completes normally.
  Not checked: a loss with more than three outstanding (the rule is the same per older slot).

``mi_split_r_edge`` (MI at router 0), ``mi_split_r_hub`` (MI at router 2)
  Requirement: item 3 of the interface redesign (RLAST from the beat count, SLVERR fill, never
  another read's beats); specification "Read path".
  Checks: 16-beat reads split into 3 to 5 R packets by response changes (each head carries
  ``first``, the burst beat index of its first beat): final packet lost with a younger same-ID
  read behind it (delivered beats, then SLVERR up to beat 16 with RLAST there, one
  ``lost_rsp``; the younger read gets its own beats); final packet lost with no younger read
  (the timeout completes it the same way, one ``timeout``, limit 10 ticks of 4 cycles);
  packets lost before a later packet of the burst: the middle of three, the first of three (a
  non-final packet follows), two middle of four (the final packet follows), the middle of four
  with a non-final packet after it, the first and third of four, the second and fourth of
  five, two adjacent middle of five with a non-final packet after them. Each packet after a
  lost one is preceded by SLVERR beats of zero data up to its ``first``, so every beat keeps
  its own position: the scoreboard compares every beat with the model's placement, and the
  test checks from the plan alone that every beat of a lost packet's positions is SLVERR with
  zero data and RLAST comes on beat 16 only; one ``poison_rsp`` per padded packet (9), no
  ``lost_rsp``, ``timeout`` or ``discard``.
  Not checked here: a packet whose ``first`` is below the beats already delivered or above
  ``len`` (drained, ``discard``): a conforming SI never sends one, and the emulator has no knob
  for it.

``mi_timeout_edge`` (MI at router 0), ``mi_timeout_hub`` (MI at router 2)
  Requirement: the reliability items (a lost or unattributable response never hangs the
  manager; the requirements' corner case "a timeout in the cycle its late response arrives");
  specification "Timeout", "Response identification" (late responses).
  Checks, with a tick every 4 cycles and a limit of 10 ticks: a read and a write whose response
  never comes (SLVERR, one ``timeout`` each, no ``late_drop``); a split read and a write
  answered 70 cycles after their request (SLVERR by the timeout, ``late_drop``, the next same-ID
  transaction gets its own response); a poisoned B (``discard``, SLVERR by the timeout); order
  behind a slowly taken 16-beat read and before a same-ID DECERR; reuse: a transaction times
  out, a same-ID one takes the slot with the next epoch, the late response of the old epoch
  arrives while the new one is outstanding and is dropped (one ``late_drop``), the new one gets
  its own response, for reads and writes; same cycle: the response offered at every offset from
  8 cycles before to 4 after the measured ``timeout`` event: each transaction answered exactly
  once (the response, or SLVERR with one ``late_drop``), both outcomes occur, the next same-ID
  transaction gets its own response. At the end ``timeout`` events equal the transactions
  answered by the timeout. Result when this section was last updated: both pass; a response
  offered in the cycle of the ``timeout`` event (offset 0) or earlier was taken as the
  response, from offset 1 on it was dropped.
  Not checked: the exact expiry cycle (a window only).

``mi_timeout_off_edge`` (MI at router 0)
  Requirement: item 5 of the interface redesign (``TIMEOUT_LIMIT`` 0 leaves no state); "Timeout".
  Checks: with the limit at 0, a lost B, a lost R, a poisoned B and a response of a skewed
  epoch (stale), each followed by a same-ID transaction: answered SLVERR by loss detection
  (``lost_rsp``; ``discard`` for the poisoned B, ``late_drop`` for the stale one), never by a
  timeout; then ``idle_o`` high; then the limit set to 40 ticks of 4 cycles and 200 random
  transactions answered within 60 cycles: no ``timeout`` or ``late_drop``.

``mi_wlast_edge`` (MI at router 0)
  Requirement: item 6 of the interface redesign (B never before the last W handshake); "Write
  path".
  Checks: 24 writes with WLAST late (1 to 4 extra beats), early and in place, W valid 3 % of the
  cycles against a zero-latency emulator: each BVALID handshake after the write's last W
  handshake (a watcher on the AXI port); WLAST mismatches answered SLVERR with a
  ``proto_err``; a write with a late WLAST whose B is lost: its timeout answer no earlier than
  nine tick periods after its last W handshake (limit 10 ticks of 4 cycles).

``mi_rready_edge`` (MI at router 0), ``mi_net_rready_edge`` (MI at router 1, background)
  Background of ``mi_net_rready_edge``: the other MI routers and router 13.
  Requirement: item 7 of the interface redesign (separate B and R buffers, reservation, a slow
  manager never holds VC0); "Response buffers and reservation".
  Checks: a manager that raises RREADY only after BVALID: 12 reads of 16 beats queued, then a
  write; its B comes while no R beat has been taken; then every read completes. RREADY held low
  for 10,000 cycles with 24 reads of 16 beats queued: in the unit bench no cycle with a
  response flit offered to the MI and not taken; in the network bench background packets
  (5 % per endpoint and cycle, 1 to 5 flits, every class) between the other endpoints, sharing
  routers and links with the MI's responses (router 13 to 5 over the link 9 to 5 that carries
  the responses of the SI at router 9), delivered in every 1,000-cycle window, ``RESULT
  mi_net_edge_rready_low_bg_lat_max`` (target at most 400 cycles); then every read completes.

``mi_quiesce_edge`` (MI at router 0)
  Requirement: item 14 (quiesce), the MI's part; "Quiesce".
  Checks: four rounds of 30 random transactions in flight (emulator latency 20 to 200 cycles),
  the bench acting as the crossing's fence (no new request; the request raised once every
  request was accepted): ``quiesce_ack`` never high while a transaction is open, rising within 20
  cycles of the last completion with ``idle_o`` high, staying high for 100 cycles, falling in the
  cycle after the request falls; one round with RREADY held low 3,000 cycles (no acknowledge
  until it rises); ``stat_o`` mirrors request and acknowledge, fenced bits 0; a request sent with
  the quiesce request high is answered normally (the MI has no fence of its own: the
  crossing's fence is tested with ``ori_axi_cdc``); then 100 transactions complete.
  Not checked: SLVERR answers of fenced requests (an SI function: ``si_fence_edge``,
  ``si_quiesce_edge``).

``mi_stream_edge``
  Requirement: "Throughput" and the requirements' streaming figure.
  Checks: 64 reads then 64 writes of 16 full-width beats, 8 outstanding, zero-wait emulator:
  ``RESULT mi_edge_stream_r_beats_per_cycle`` (target 16/17 = 0.941), ``RESULT
  mi_edge_stream_r_util`` (target 0.90), ``RESULT mi_edge_stream_w_flits_per_cycle`` (target 1.0).
  Result when this section was last updated (reservation on, ``mi_rbuf_beats`` 128): R 0.942
  beats per cycle, W 1.000 flits per cycle (passes); ``mi_net_stream_edge``: R 0.942, W and AW
  1.000 flits per cycle (passes).
  Not checked: the endpoint-clock utilization through the clock crossing (``top_perf_edge``).

``mi_region_edge`` (MI at router 0)
  Requirement: address regions programmable from the register block; "Address decode".
  Checks: writes of ``{enable, dest}`` for every router number 0 .. 16 on the first region: the
  non-SI numbers answer ``err`` and read back unchanged, the SIs are taken; base and limit of
  that region written with all ones, alternating bits and zero (read back as the 20 page bits,
  the bits above 0) and restored; word 3 of the region, a misaligned offset and the first
  offset above the 16 regions answer ``err`` on read (data 0) and write (no region word
  changed; registers specification, "Node register window"); then 60 random transactions
  decoded by the model's reset map.

``mi_stray_edge`` (the build of ``mi_directed_edge``, ``+mi_test=stray``)
  Requirement: AXI network interface specification, "Manager interface" (VC1 and VC2 carry
  nothing toward an MI; a head there is drained and pulses ``discard``) and "Events" (two or
  more sources of one kind in a cycle wait in a pending count saturating at 15).
  Checks: the emulator presents a single-flit packet on VC1 and on VC2 in every cycle of a
  burst, the MI otherwise idle: bursts of 8, 15, 16 and 40 cycles give 16, 30, 31 and 55
  ``discard`` pulses (``min(2n, n + 15)``), no other event; then 100 random transactions with
  stray bursts of 1 to 30 cycles beside them complete and pass the scoreboard.
  Not checked: the discard count with response discards in the same cycles; whether the
  assembled NI can saturate the count at all (its flits arrive over one link at one flit per
  cycle, so by reasoning, not checked, it cannot keep two sources busy for 16 cycles).

``mi_pages_edge``, ``mi_pages_hub``, ``mi_lite_pages_hub`` (the builds of ``mi_directed_*``, ``+mi_test=pages``)
  Requirement: item 8 (address regions); AXI network interface specification "Address decode"
  (4 KiB granularity).
  Checks: two regions the reset map leaves disabled programmed through the node registers (a
  three-page range and a single page in the unmapped space, bits above the 20-bit page width
  written ones and reading 0), the model's map given the same regions; bursts written and read,
  each outcome taken from the model and the model's outcome compared with the specification's:
  a 16-beat INCR at the first byte of the first page, a single beat at the byte before the base
  (DECERR), a 16-beat INCR ending on the last byte of the last page, a 16-beat WRAP and a
  16-beat FIXED in the last page, a single beat at its last byte (all to the region's SI), a
  16-beat INCR and a single beat at the first byte of the page after the limit (DECERR), an
  INCR from the last page across its end (SLVERR, AXI4 only), the first and last bytes of the
  single-page region and the page after it (DECERR); AXI4-Lite: single full-width beats at the
  same places. The scoreboard checks every response and the event counts.

``mi_reset_edge``
  Requirement: reset under traffic.
  Checks: four resets at random cycles under traffic; BVALID, RVALID and the injection valids low
  in reset; 300 transactions after the last reset pass the scoreboard.

``mi_net_random_edge``, ``mi_net_directed_edge``, ``mi_net_stream_edge``, ``mi_net_reset_edge``
  Requirement: as the unit tests, with the real ``ori_ni_flit_port`` and ``ori_network``.
  Checks: as the unit tests (2,000 random transactions) without poisoned flits and truncation;
  no error event at any router or flit port; the stream figures ``RESULT mi_net_edge_*``
  (``mi_net_edge_stream_w_aw_flits_per_cycle`` counts the W and AW flits sharing the MI's
  injection link, target 1.0).
  Not checked: bit errors in the network (the router and network benches inject them).

AXI agents and protocol checker
  ``dv/agents/axi`` (manager, memory-backed subordinate, AXI4-Lite variants, monitor) and
  ``dv/common/ori_axi_checker.sv`` are exercised by the MI tests above (manager, monitor,
  checker). The subordinate agents and the checker's burst-legality and WLAST rules are not
  used by an MI test; they were run back to back with the manager on a scratch bench (2,100
  transactions, random backpressure and latency, out-of-order responses, write/read-back of 50
  INCR bursts) and the checker fired on illegal bursts and on misplaced WLAST; that bench is not
  part of ``make test``.


Formal
------

``make -f dv/formal/formal.mk formal`` runs every ``dv/formal/*.sby`` with SymbiYosys (Yosys
``read_slang``; engines ``abc pdr`` or ``smtbmc yices``) and fails unless every task of every
proof reports PASS: a failed, undecided (UNKNOWN), timed-out (1,200 s of wall time per
proof) or errored task,
a task without a status and a missing tool (``sby``, ``yosys``, ``yosys-abc``,
``yosys-smtbmc``, ``yices-smt2``) are failures. Per-task results: ``build/formal/summary.txt``.
Every proof is unbounded: PDR, or k-induction (a basecase BMC of the stated depth plus the
induction step). The run took 42 s in total on this machine when idle (``cdc_fifo`` ``ptr``
37 s, every other task 1 s or less); ``cdc_fifo`` ``ptr`` took 109 s of wall time (70 CPU-s)
with the machine loaded twelve times over, and a CI run with the tests beside it ended it at
the former limit of 240 s after 11 s of engine time, so the limit is 1,200 s of wall time.
SymbiYosys measures it in wall time, so a loaded machine needs the margin.
The last whole run (``make formal``, after the sender proof took the detector's rule into
``link_pre_det.sby``; load average 21 to 25 on the 8 cores): every task of every proof PASS,
3 min 56 s of wall time and 182 CPU-s for the target; ``cdc_fifo`` ``ptr`` 142 s (94 CPU-s),
``link_pre_det`` ``edge`` 40 s, ``link_sender`` ``hub_l1`` and ``edge_l2`` 22 s each,
``link_receiver`` ``hub`` 12 s, every other task 5 s or less.

Each harness ``dv/formal/ori_<cell>_fv.sv`` instantiates the cell, leaves every input free and
instantiates ``dv/formal/ori_<cell>_sva_chk.sv``, where the properties are written once,
against models written from the common-cell and clock-crossing documents: a pointer model,
counts of handshakes, tracked words. The macros of ``dv/formal/ori_fv_prop.svh`` make each
property an immediate assertion (or assumption) under ```ifdef FORMAL`` (``read_slang`` takes
no implication or sequence) and a concurrent assertion in simulation, where the same module
runs under Verilator in the ``formal_sva_*`` tests on random stimulus (the cells' own
assertions run there too; the credit-loop assumptions of the formal harness are assertions
there). The FIFO, credit-counter, arbiter and link-receiver benches instantiate the harness
itself (cell and checker, outputs for the bench), so that the proof and the bench share one
instance of each; only the first-cycle reset assumption (```ORI_FV_RESET_FIRST``) is under
```ifdef FORMAL`` alone. The clock-crossing FIFO bench instantiates the cell and the checker
itself, with its own per-side reset flops. ``read_slang`` defines ``SYNTHESIS``, so the cells' own ```ORI_ASSERT`` checks are
empty in the proofs. Each simulation bench also fails if its stimulus did not reach the
states that make the properties non-vacuous.

A planted-bug check was run by hand (not part of the target) on copies in the scratch build
folder, each with one deliberate change, and every proof concerned then failed:
a fairness bound of ``NumReq - 2``; an arbiter copy whose pointer update sets every mask bit
(``GntIsNextInOrder``, step 2); a credit model reset to ``Depth - 1``; inverted expected data
of tracked word A (``ori_fifo``, step 2) and B (``ori_fifo`` ``Depth = 3``: PDR found the
failure but the SymbiYosys trace conversion ended in an internal error, so the task reported
ERROR, also a failure; ``ori_cdc_fifo``, step 12); a full bound of ``Depth - 1`` (step 17);
flag latency bounds of 2 edges instead of 3 (``WrReadyLatency`` step 29, ``RdValidLatency``
step 8); a synchronized pointer required equal to the real one (step 5); a CDC FIFO copy whose
full compare inverts no pointer bit (stays full after reset: ``WrReadyLatency``, step 7); and a
copy that inverts only the top bit (the binary rule applied to gray code: ``NoWriteWhenFull``,
step 19). The arbiter copy and the CDC FIFO copy without inverted bits were also run in the
``formal_sva_rr_arb`` and ``formal_sva_cdc_fifo`` benches and failed there
(``GntIsNextInOrder`` at 11 ns, ``WrReadyLatency`` at 19 ns).

ori_rr_arb (``rr_arb.sby``)
  Tasks (``NumReq`` / ``NumLevels``): ``n1_l1``, ``n4_l1``, ``n8_l1``, ``n5_l3``. Engine
  ``abc pdr``. Assumption: reset in the first cycle; requests, priorities, ``update_i`` and
  ``rst_ni`` free afterwards. Result: all PASS.
  Properties: ``GntOneHot0``; ``GntOnlyToReq``; ``GntWhenReq``; ``GntValidIsAnyGnt``;
  ``GntIdxMatchesGnt``; ``GntTopLevel`` (the grant is of the highest requested level, a
  ``prio_i`` above the top level counting as the top level); ``GntIsNextInOrder`` (the grant is
  exactly the first requester of that level at or after a pointer model that starts at 0 and
  moves one past the index of a used grant, wrapping); ``GntHeldNoUpdate`` (without
  ``update_i``, unchanged requests and priorities get the same grant); ``GntFair``
  (``NumLevels = 1``: per requester, a counter of used grants to others while its request is
  held, cleared when it drops or is granted with ``update_i``, never exceeds ``NumReq - 1``).
  Not checked: fairness between levels (a higher level may starve a lower one, as specified);
  fairness with ``NumLevels > 1``.

ori_credit_counter (``credit_counter.sby``)
  Tasks ``d1``, ``d6``, ``d8`` (``Depth``). Engine ``smtbmc yices``, k-induction, depth 4;
  the induction step closed at the first step. Assumptions: reset in the first cycle; no
  consume without ``avail_o``; no return while ``full_o`` (both are credit-loop rules of the
  specification). Result: all PASS.
  Properties: ``CountMatchesModel`` (``count_o`` equals a model: ``Depth`` after reset, minus one
  per consume alone, plus one per return alone); ``CountInRange`` (never above ``Depth``);
  ``AvailDecode`` (``avail_o`` exactly when count > 0 or ``return_i``); ``FullDecode``.

ori_fifo (``fifo.sby``)
  Tasks ``d1``, ``d3``, ``d4`` (``Depth``; 2-bit data). Engine ``abc pdr``. Assumption: reset in
  the first cycle; writes, reads, ``clr_i`` and ``rst_ni`` free afterwards (the properties need
  no assumption on the ready/valid inputs: a write is taken only with ``wr_ready_o``, a read
  only with ``rd_valid_o``). Result: all PASS.
  Properties: ``LevelMatchesModel`` (``level_o`` equals accepted writes minus reads since reset
  or flush); ``LevelInRange``; ``NoOverflow`` (that count never exceeds ``Depth``);
  ``NoUnderflow`` (no read accepted at count 0); ``WrReadyDecode`` (``wr_ready_o`` exactly when
  not full, so low when full also with a read in the cycle); ``RdValidDecode`` (exactly when not
  empty: no fall-through); tracked words: a word A and a later word B, chosen by free inputs
  among the accepted writes, each with a position (entries ahead of it, decremented by every
  read): ``TrackedAData`` and ``TrackedBData`` (the read at position 0 returns the written
  value), ``TrackedOrder`` (A ahead of B), ``TrackedAInside`` and ``TrackedBInside`` (a tracked
  word is inside the FIFO until read; a flush drops the tracking).

ori_cdc_fifo (``cdc_fifo.sby``)
  ``Depth = 8`` (the smallest legal depth), 2-bit data. Multiclock mode: ``wr_clk_i`` and
  ``rd_clk_i`` are free inputs, so the clocks have any ratio and phase and their edges may
  coincide. Reset as specified: one free asynchronous reset asserts both sides together; each
  side is released by a flop of its own clock, either side first. The synchronizer flops are
  ideal flops (metastability not modelled; with a flop that resolves late the latency bounds
  below would be one edge longer). The pointers, synchronized pointers and storage are
  observed inside the cell (``wr_bin_q``, ``wr_gray_q``, ``rd_bin_q``, ``rd_gray_q`` named by
  the clock-crossing document; ``wr_gray_sync``, ``rd_gray_sync``, ``mem_q`` the cell's names
  for the synchronized copies and the storage); the harness decodes gray to binary itself.
  Result: both tasks PASS.
  Task ``ptr``, engine ``abc pdr``: ``WrGrayOneBit`` and ``RdGrayOneBit`` (at most one bit
  changes per edge of the pointer's own clock); ``WrGrayIsCount``, ``RdGrayIsCount``,
  ``WrBinIsCount``, ``RdBinIsCount`` (the pointers equal the counts of accepted writes and
  reads); ``OccInRange`` (writes minus reads in [0, ``Depth``]); ``WrSyncNotAhead`` (the write
  pointer seen by the read side lies between the read pointer and the real write pointer);
  ``RdSyncNotAhead`` (the read pointer seen by the write side lies between the write pointer
  less ``Depth`` and the real read pointer); ``NoWriteWhenFull`` (``wr_ready_o`` only while fewer
  than ``Depth`` entries are held); ``NoReadWhenEmpty`` (``rd_valid_o`` only while an entry is
  held); ``WrReadyLatency`` and ``RdValidLatency`` (a flag that is conservatively full or empty
  clears by the third edge of its own clock at which the FIFO is not full or not empty, after
  reset or after the other side's handshake; two edges is not enough, see the planted bugs).
  Task ``data``, engine ``smtbmc yices``, k-induction, depth 20, induction closed at the first
  step, with the ``ptr`` properties as assumptions (sound because task ``ptr`` proves them; a
  design that fails ``ptr`` can pass ``data``, and the target fails on ``ptr``): tracked word A
  and a later word B, chosen at write edges by free inputs; ``TrackedAData`` and
  ``TrackedBData`` (the read at the tracked word's write count returns its value);
  ``TrackedOrder`` (B is read after A); lemmas ``TrackedFlags``, ``TrackedAInside``,
  ``TrackedBInside``, ``TrackedAStored``, ``TrackedBStored`` (the entry keeps its value until
  read), ``TrackedBAfterA``.
  Not checked: one-sided resets (not supported by the specification); metastability; the data
  settling constraint of the storage paths (a timing constraint, not a logic property).

Simulation benches of the same properties (``dv/formal/ori_*_sva_chk.sv``)
  ``formal_sva_rr_arb`` (``NumReq = 4``, ``NumLevels = 1``) and ``formal_sva_rr_arb_l3``
  (5 / 3): 20,000 cycles of random requests held for runs of cycles, random priorities,
  ``update_i`` 3 in 4, resets under traffic; fails unless the fairness count reached
  ``NumReq - 1`` (plain round robin) or requests of two levels met in at least a tenth of the
  cycles. Result: 14,004 and 14,530 used grants, fairness count 3 of 3, 13,035 mixed-level
  cycles; PASS.
  ``formal_sva_credit_counter`` (``Depth = 6``): a sender that consumes only with ``avail_o``
  and a receiver that returns only while credits are outstanding, phases that drain and
  refill, resets under traffic; the two formal assumptions are assertions here. Fails unless
  count 0, ``Depth`` and a zero-bubble consume were reached (8,149, 905 and 2,141 cycles);
  PASS.
  ``formal_sva_fifo`` (``Depth = 4``) and ``formal_sva_fifo_d3`` (3): 20,000 cycles, 8-bit data,
  fill and drain phases, flushes and resets under traffic; fails unless full, empty and both
  tracked-word checks were reached (A checked 1,135 and 1,186 times, B 358 and 308); PASS.
  ``formal_sva_cdc_fifo`` (write 400 MHz, read 500 MHz, 700 ps phase) and
  ``formal_sva_cdc_fifo_slow_rd`` (write 500 MHz, read 100 MHz): 20,000 write cycles, 8-bit
  data, fill and drain phases, an asynchronous reset of both sides at random times with
  release by a flop of each side's clock; each property checked at the clock of the side it
  constrains, occupancy at both. Fails unless the FIFO was full and both tracked words were
  checked (A 34 and 26, B 34 and 25; the tracking is one word pair per reset, as in the
  harness); PASS.
  Not checked in simulation: clock ratios other than these two; the tracked words cover one
  pair per reset interval, not every word (every word is covered by the proof, where the pair
  is chosen freely).

Reliability: error log and error injection
------------------------------------------

Benches in ``dv/tb/rel``, written from the reliability specification ("Error log node",
"Summary chain and interrupts", "Error injection"), the router specification ("Errors") and
the network document ("ori_ni_flit_port"). Expected values come from the bench's own model of
the log node (``ori_rel_log_model``), the bench SECDED code (``dv/common/ori_tb_flit_pkg.sv``)
and the reference model's routes over DPI, never from the design. Where a bench stands in for
the error-log node it clears ``arm`` at the clock edge that samples ``inj_fire_o`` high, as
``INJ_CTRL`` with ``every`` clear does.

``rel_log_edge_r5``, ``rel_log_hub_r0``
  Requirement: reliability unit "each router captures its first error: syndrome, VC, source
  and destination", register block "error-injection controls" and "error and timeout
  interrupts" (summary chain); reliability specification "Error log node", "Summary chain and
  interrupts", "Error injection" (registers). Configurations: edge router 5 (all five ports, an
  NI and an MI) and hub router 0 (ports East, South, West; no NI, no MI).
  Checks: reset values of ERR_STATUS, capture and counter registers; every injection register
  of every present port (router output ports, the NI injection port where present) written
  with random values and read back, and the ``inj_t`` outputs equal to them; ``arm`` cleared in
  the cycle after an ``inj_fire_i`` pulse when ``every`` is clear and kept when it is set, the
  other ports unchanged; 24 random event bursts (both sides of every present port, the NI
  ejection port and NI event pulses, several in the same cycle, rates drawn per burst), after
  each one every counter (``0x220 + 4*(8p+k)``), every NI event counter (``0x2E0 + 4k``),
  ERR_STATUS, ERR_CAP_KIND, ERR_CAP_INFO and ERR_CAP_NI against the model, then a random
  ERR_CLEAR (capture, counters, both or none) and the registers again; 16 directed cycles with
  events on many ports at once (lowest port wins, the others set overflow); corrected events
  counted and never captured; NI pulses (all eight ``ni_evt_t`` bits, random) captured as
  kind 7 except decerr and proto_err; each NI event bit alone (k = 0 .. 7, lost_rsp k = 6 at
  0x2F8 and sub_timeout k = 7 at 0x2FC among them): its counter, a capture of kind 7 with
  ERR_CAP_NI exactly that bit (not for decerr and proto_err), ERR_STATUS[3] and the summary's
  timeout bit set by timeout and sub_timeout only, kept by ERR_CLEAR[1] and cleared with the
  capture by ERR_CLEAR[0]; a sub_timeout while a lost_rsp capture is held (overflow, timeout
  flag, capture kept); lost_rsp, sub_timeout, decerr and proto_err in one cycle (one
  capture); unmapped words (0x214 - 0x21C, words 6 and 7 of every counter and injection
  block, 0x3C0, 0x3FC), unaligned offsets, and writes of read-only registers (ERR_STATUS,
  the captures, NI_EVT_CNT 6 and 7, a port counter) answered err, every register unchanged
  afterwards;
  ``summary_o`` one cycle after ``summary_i`` equal to ``summary_i`` OR the node's {timeout,
  error} flags, with random ``summary_i``; 24 random reads and writes to ``0x000 - 0x1FF``:
  passed to the MI port unchanged (write, address, data) and the MI's answer (err, rdata,
  after 1 to 3 cycles) returned, or answered err without an MI request on a node without an
  MI; reset under event traffic; saturation: every counter driven past 0xFFFF (262,180 cycles
  of events on every source), reading 0xFFFF with ERR_STATUS[2] set, ERR_STATUS[2] clear while
  every counter is below 0xFFFF, counters and ERR_STATUS[2] cleared by ERR_CLEAR[1]. Absent
  ports and, on the hub node, the NI inputs are driven zero and their counters must read zero.
  Interpretations where the specification leaves a choice: overflow is
  set only by events that would capture (corrected events and decerr/proto_err pulses do not
  set it); when both sides of the winning port capture in the same cycle either event is
  accepted, likewise any port-5 candidate (NI ejection or NI pulse); ERR_CAP_NI is compared in
  its capturing bits only when the capture cycle also had decerr or proto_err (the register
  table says "the ni_evt_t bits of the captured NI event", the microarchitecture masks those
  two off); ERR_STATUS[2] is not checked in the cycles where a counter sits exactly at 0xFFFF
  before a further event (the specification does not say whether reaching or exceeding sets
  it).
  Not checked: mask register bits beyond the configuration's codeword widths (the
  specification leaves their storage open; the units ignore them); ERR_CAP_KIND port, VC and
  ERR_CAP_INFO of an NI capture (given by the microarchitecture only); injection registers of
  absent ports; events in the same cycle as an ERR_CLEAR write (registers are read and
  cleared while the event inputs are idle); cycle-exact timing of counters and capture after
  an event (only the one-cycle summary register is timed).

Error status 2.0 (reliability specification, "Error log node"): in ``rel_log_*`` ERR_STATUS
is written back to clear (bits 0 - 3 write-1-to-clear, each on its own; random subsets in the
random phase; ERR_CLEAR bit 0 without effect, bit 1 the counters with every flag kept); bit 2 is
the counter-overflow flag, whose every step (with the counters') the node model takes from the
C++ model (``ori_model_err_cnt_step``); bit 4 reads the link flag input, driven by the test
(``phase_link``: ERR_STATUS, error summary, group bit, unchanged by writes); ``summary_o``
carries the group bit of the router set exactly while ERR_STATUS is nonzero; ERR_STATUS is no
longer among the read-only offsets of the err checks. Saturation: after all counters reach
0xFFFF the flag is cleared, further events at the saturated counters leave it clear (the
event that saturates a counter sets it, later ones do not), the counters are cleared.

``rel_log_race_edge_r5`` (the build of ``rel_log_edge_r5``, ``+rel_log_phases=race``)
  Requirement: architecture "Errors and reliability" (an event between the service's read and
  its clear stays pending); reliability specification "Error log node".
  Checks: with a capture held, ERR_STATUS read and written back while a capturing event is
  driven 4 cycles before to 4 cycles after the start of the write-back: ERR_STATUS afterwards
  overflow (the event met the held capture) or captured (after the clear), both outcomes
  required, never zero; the event counted; the error summary and the group bit still set; a
  second read and write-back leaves ERR_STATUS zero and the summary clear. The same with an NI
  timeout pulse: before the clear it merges with the timeout flag that was read and stays
  pending as overflow only (the timeout summary falls), after it the flag is set again; both
  outcomes required (counts printed).
  Not checked: the model's capture fields in the race cycles (the model is reset around them).

``rel_log_sat_edge_r5`` (the build of ``rel_log_edge_r5``, ``+rel_log_phases=sat``)
  Requirement: architecture "Errors and reliability" (16-bit saturating error counters with an
  overflow flag); reliability specification "Error log node".
  Checks, for a route-error counter, a corrected-payload counter, a VC-mismatch counter driven
  two events a cycle (header and payload side) and the NI port's corrected-header counter, one
  at a time, against the model: 0xFFFE (0xFFFC with two a cycle) leaves the counter-overflow
  flag clear; the event that reaches 0xFFFF sets it (two events from 0xFFFC stay at 0xFFFE, two
  from 0xFFFE reach 0xFFFF); ERR_CLEAR[1] zeroes the counters and keeps the flag; its
  write-1-to-clear clears it; the route-error counter driven to 0xFFFF once more sets it
  again, its write-1-to-clear clears it with the counter still at 0xFFFF, and a further event
  neither wraps the counter nor sets the flag.

``rel_inject_router_edge_r5``, ``rel_inject_router_hub_r5``
  Requirement: register block "error-injection controls"; architecture "flip a chosen mask of
  header or payload bits, after encoding, in the next or every flit of a chosen VC";
  reliability specification "Error injection" (router side), router specification ports
  ``inj_i`` / ``inj_fire_o``.
  Checks: random packets of 1 to 4 flits on every present input and VC (routes from
  ``ori_model_route``), receivers with random backpressure, every output flit compared with
  the sent flit: a flit visible on output ``o`` in cycle ``t`` carries exactly the masked
  codeword bits flipped when ``inj_i[o]`` had ``arm`` set and its VC in cycle ``t - 1`` (the
  cycle it entered the output link register), and is unchanged otherwise; every such flit has
  an ``inj_fire_o[o]`` pulse in that cycle and every pulse belongs to such a flit; 27 (edge)
  or 24 (hub) next-flit single-bit header flips, every header codeword bit at least once, a
  third of them with random junk mask bits beyond the codeword widths (ignored): exactly one
  flit flipped on the armed port and VC, none elsewhere, the bench decoder sees a single error
  with that bit's syndrome whose correction gives the sent codeword, the payload unchanged;
  three ``every`` windows of 400 cycles (a payload bit, with a header bit in one of them):
  every flit of the VC on that port flipped, one pulse per flit, ``arm`` kept; 12 next-flit
  double-bit payload flips: the payload codeword is uncorrectable, the header unchanged and
  poison clear; reset under traffic with an armed ``every`` injection, then one more flip;
  final drain: every flit delivered, every credit back, pulses equal flipped flits.
  Not checked: injection on a flit that the router itself corrected or poisoned in stage 2
  (its expected value is the corrected flit with the mask applied; the inputs carry clean
  flits); ``inj_i`` of absent ports (only that they never fire).
  Result (seed 1): edge 40 trials, hub 37; every-flit windows flipped 39 to 114 flits each;
  PASS.

``rel_inject_net_edge``, ``rel_inject_net_hub``
  Requirement: reliability unit "single-bit errors are corrected in place and counted", "an
  uncorrectable payload error poisons the packet", "an uncorrectable header is discarded at
  that input, draining exactly to its tail"; reliability specification "Error injection";
  router specification "Errors"; network document "ori_ni_flit_port" (ejection).
  Checks: ``ori_network`` with ``ori_ni_flit_port`` at every endpoint; per trial an endpoint
  pair, a class and a router on the reference model's path; an injection armed on that VC at
  that router's output port toward the next router (24 trials) or at the source NI flit port's
  injection link (8 trials), then one packet of 2 to 4 flits while background packets of the
  other classes run between random endpoints (all delivered intact). Single header bit: the
  packet arrives intact and the only event in the network is ErrHdrCorr at the next router's
  input port with the VC, the bit's syndrome, SrcID and DestID. Single payload bit: likewise
  ErrPlCorr on the payload side. Two payload bits: the packet arrives poisoned at the
  destination NI with its head payload as received, and the only event is ErrPlUncorr at the
  next router's input port. Two header bits on the head flit: the packet never arrives, the
  only event is ErrHdrUncorr at the next router's input port (VC and syndrome), every endpoint
  link's credit balance is zero, and a credit probe of the same path and class with the
  destination's sink stalled takes exactly ``2 + routers * vc_depth + ni_depth`` flits (no
  credit lost on any link of the path) and delivers them. Every trial: one ``inj_fire_o``
  pulse, on the armed port, and ``arm`` cleared.
  Not checked: an uncorrectable header in the middle of a packet (covered at router level by
  ``router_errors_*``); injections on a VC carrying other traffic in the network (the flipped
  flit is identified by keeping the trial VC otherwise idle); the NI flit port's injection
  side at unit level.
  Result (seed 1): 32 trials and 8 credit probes on each fabric, 559 (edge) and 511 (hub)
  packets delivered and checked; PASS.

Link layer with retry
---------------------

Written from the link document (every section) and the architecture, "Link layer with retry";
expected values come from the reference model's link part (``ori_model_link``, C++ model
document, "Link layer with retry") and, independently of it, from the benches' scoreboards,
never from the design. ``link_retry`` is 1 on the edge fabric and 0 on the sensor hub; the
benches use the shipped configurations with ``link_retry = 1``
(``dv/tb/link_retry/ori_lr_cfg_pkg.sv``). The router, error-injection router and NI flit port benches, whose link agents speak the VC and
credit layer, use them with ``link_retry = 0`` (``dv/common/ori_tb_cfg_pkg.sv``).

Link-pair bench ``dv/tb/link_retry`` (top ``tb``, parameters ``CfgIdx`` and ``Lookahead``): one
``ori_link_sender`` and one ``ori_link_receiver`` (depth ``Cfg.vc_depth``) joined by a wire
model that XORs the bench's flips onto the forward control codeword, the flit and the backward
codeword in any cycle; a traffic source per VC (``ori_lr_source``: grants only with credit,
offers the flit ``Lookahead - 1`` cycles after its grant, as the router and the NI do, with the
damage a test gives it before the sender, and packets poisoned where a test asks); a
receiver buffer model with random holds and discards (``ori_lr_sink``: departures are the
credits due, ``leave_i``; a discard is ``disc_i`` with ``acc_o``); ``hdr_bad_i`` from the
bench's own SECDED check of the arriving header and its VC compare, ``hdr_poison_i`` from the
poison bit of its corrected header. Checks in every cycle of every test:

* every output of both modules against the model (``credit_avail_o``, the link register's
  control codeword and flit, ``enter_valid_o``, both fire outputs, both event outputs with
  ``exp_seq`` and ``rcv_seq``, ``perf_o``, ``acc_o``, the backward register); the grants follow
  the model's ``credit_avail``, so a design that differs fails in the first cycle it does;
* the scoreboard, model-independent: every granted flit accepted once, in order within its VC,
  equal to the flit as offered after the bench's correction of single-bit errors; an accepted
  flit with an uncorrectable header only when its header was uncorrectable as offered (case
  4b, bit for bit), with an uncorrectable payload only when the payload was uncorrectable as
  offered (4e, bit for bit) or the header carries poison (4d); the link register's flit with
  the damage it was offered with (the model's replay buffer);
* credits conserved (assertion ``CreditsConserved``): whenever the link has settled (six
  cycles without a grant, an accept, a credit due or a backward flip, and nothing granted that
  is not yet accepted), the sender's credit counter plus the flits in the receiver buffer model
  equal the depth in every VC; at every drain the model's counters are back at the depth;
* the formal properties of both modules in their concurrent form
  (``ori_link_sender_sva_chk``, ``ori_link_receiver_sva_chk``, below), their environment
  rules as assertions on the bench.

Every test runs on the edge fabric (64-bit payload, lookahead 2 as at a router output,
``*_edge``) and on the sensor hub (32-bit payload, lookahead 1 as at the NI injection port,
``*_hub``); the soak also with the other lookahead (``link_retry_soak_edge_l1``,
``link_retry_soak_hub_l2``). Tests of one configuration share one build (``+test=``).

``link_retry_single_*``
  Every single-bit error of the header codeword and of the payload codeword (data and check
  bits), each on a flit sent for the first time, under random traffic on all VCs. Expected: no
  link event, no retry, every hit flit accepted and corrected downstream (corrected count equal
  to the injections: 91 edge, 55 hub).

``link_retry_double_*``
  Every double-bit error of both codewords (every pair of positions: 171 + 2,556 on the edge,
  120 + 741 on the hub), each on a new flit and spaced apart. Expected: one ``LinkErrHdr`` per
  header pair, one ``LinkErrPl`` per payload pair, one retry each, no other event.

``link_retry_ctrl_*``
  Every single-bit error of the forward control codeword (valid, seq, gen, check bits: 12) on a
  word carrying a flit and on an idle word: one ``LinkErrCtrl`` and one retry each (24). Every
  single-bit error of the backward codeword (cumulative credits, ACK sequence, NACK, gen,
  check bits: 20) on an ACK word and on a NACK word made by an uncorrectable payload first:
  ``LinkErrBwd`` for each (40), one retry per NACK, no failure, credits conserved.

``link_retry_burst_*``
  Forward bursts of 2 to 12 consecutive words with a two-bit control flip, of 2 to 6
  consecutive flits with uncorrectable headers and payloads, backward bursts of 1 to 7 bad
  words (below the failure limit), and ten bursts of 4 to 7 cycles of random flips on both
  directions at once. Expected: the model's prediction, no ``LinkErrFail``.

``link_retry_replay_*``
  Errors during a replay: an uncorrectable payload, then one on the first, second or third
  replayed flit (two ``LinkErrPl``, two retries each); a control error on the first replayed
  flit (``LinkErrCtrl`` without a NACK under drop, then ``LinkErrSeq`` on the next flit, two
  retries); back-to-back NACKs: the expected flit of three replays in a row hit (four NACKs).

``link_retry_nack_*``
  Lost NACKs: for n = 1 to 7, an uncorrectable payload, then the next n NACK words hit (a
  random backward bit, and the nack bit itself): n ``LinkErrBwd``, exactly one retry, no
  failure.

``link_retry_fail_*``
  Eight bad backward words in a row: one ``LinkErrFail``, ``perf_o.failed`` set, eight more do
  not report again, traffic delivered; reset clears the flag; ``flit_flip_i`` with two payload
  bits on every flit for 80 flits, replays included: the replay limit is reached (one
  ``LinkErrFail``, at least 8 retries), then the link recovers and delivers every flit.

``link_retry_inject_*``
  The modules' own injection inputs: ``flit_flip_i`` on each header bit (corrected downstream,
  no retry), ``flit_flip_i`` with two payload bits 20 times (``LinkErrPl`` and a replay that
  is accepted clean: the replay buffer holds the flit as offered), ``link_inj_i.fwd_mask`` on
  each forward control bit (``LinkErrCtrl`` and a retry each), ``link_inj_i.bwd_mask`` on each
  backward bit (``LinkErrBwd`` each); fire outputs checked in every cycle.

``link_retry_soak_*``
  40,000 cycles: random packets, holds of 0 to 5 cycles, 5 % discards, random flips on both
  directions in 3 % of the cycles each (forward 1 to 3 control bits or 1 to 2 header or payload
  bits, backward 1 to 3 bits), now and then an injection through the inputs, a reset under
  traffic in the middle.

``link_retry_busy_*``
  The soak stimulus (seed 2) with ``+check_busy``: in every cycle ``busy_o`` of the sender must
  be set while the replay buffer holds an entry or the backward word as it arrives differs from
  the last good one, and ``busy_o`` of the receiver while it drops, a credit falls due, or the
  forward ``lnk`` field differs from the previous cycle's (link document, "Module ports"). The
  other tests do not check ``busy_o``. Both fail on the design as merged: the sender's
  ``busy_o`` stays low for a bad backward word that differs from the last good one only in its
  nack, gen or check bits (known-issues list).

``link_retry_prelink_*``
  Errors that enter the link (link document, "Errors that enter the link"): the bench damages
  a granted flit before the sender. Phases and their totals: every two-bit header damage (171
  pairs edge, 120 hub) accepted as 4b and every two-bit payload damage (2,556 edge, 741 hub)
  as 4e, with no link event, retry or replayed flit; every one-bit damage not marked and
  corrected, no retry; 40 poisoned packets damaged upstream (4e, no event); 40 poisoned flits
  hit on the wire (4d: 40 ``LinkErrPl``, no retry); 20 payload-damaged flits whose header is
  hit on the wire in their first sending (20 ``LinkErrHdr``, 20 retries, each replay accepted
  as 4e); 20 header-damaged flits whose payload is hit (4b, no event); 20 header and 20 payload
  flips on clean flits (still 40 retries); every granted flit damaged for 2,000 cycles (about
  2,000 accepted as 4b or 4e, no event, the link never failed); then 20,000 cycles of random
  traffic with 5 % of the flits damaged (one or two bits), 10 % of the packets poisoned, random
  flips on both directions and a reset under traffic. Every phase also requires zero control,
  sequence and sender events and zero cycles with ``perf_o.failed``. Result: both pass
  (``make test``'s ``dv/run_test.sh``; edge: 43,609 cycles checked, 394 flits damaged before
  the sender in the random phase, 0 mismatches against the model). A copy of the receiver
  that NACKs every uncorrectable codeword as before the change (a deliberate test bug, not in
  the repository) fails ``link_retry_prelink_edge`` in cycle 10 (``acc_o`` against the model,
  and the assertions ``AccRule``, ``EvtKind``, ``MarkedHdrAcc``, ``MarkedNoNack``).

Not checked by the link-pair bench: errors of four or more bits in one codeword (beyond what
the code detects; the stimulus never makes them, also not by adding a wire flip to a flit the
sender's ``flit_flip_i`` already hit); the pair at a depth other than ``Cfg.vc_depth`` (the
hub's NI depth is the same 4, the edge's 6).

Router with the link layer, ``dv/tb/link_router`` (top ``tb``, parameters ``CfgIdx`` and
``RouterId``): ``link_router_retry_edge_r5`` (edge router 5, all five ports) and
``link_router_retry_hub_r5`` (hub router 5). An ``ori_link_sender`` of the bench (lookahead 1,
the source's grants on its ``credit_avail_o``) feeds every present input, an
``ori_link_receiver`` of the bench and a buffer model end every present output, each link
through a wire model. Checks: the router bench's scoreboard (``ori_router_sb``: each flit once
and unchanged, so never poisoned, on the reference model's output port, packets contiguous per
output VC, in order per input VC; no event on ``hdr_err_o`` or ``pl_err_o``) on the flits the
crossbar hands to each output's sender (a probe on its ``nxt_*``: a replay on one output link
lets packets of one input VC to two outputs leave the router in either order, legally, so the
switch order is only visible there); per output and VC, the flits the bench receiver accepts
equal those, once each and in order; at every drain the bench senders' credit counters are
back at the router's depth. Phases: random packets on every input and VC; per present input,
8 uncorrectable headers, 8 uncorrectable payloads, every single forward control bit and 8
backward bits, each on a flit sent for the first time (expected at that input: one
``LinkErrHdr``, ``LinkErrPl`` or ``LinkErrCtrl`` of the router's receiver per forward flip and
one retry of the bench sender each); 8,000 cycles of random flips on every link of the router,
both directions. ``link_router_retry_gating_edge_r5`` and ``link_router_retry_gating_hub_r5``
run the same with the router's clock gate enabled from time 0 (``+clkgate``),
``link_router_retry_gating_late_*`` with it enabled from cycle 20 (``+late_clkgate``); each
fails unless the gate closed in some cycles (47 to 49 here: the traffic keeps the router busy
almost always, so the gate closes mainly in the drains). The two runs gated from time 0 fail on
the design as merged: the router senders' assertion ``NxtFollowsConsume`` fires at the first
gated edge after reset (known-issues list); the late-gated runs pass. Not checked: the router's own output
credit counters (only through delivery); the router's link events against a model (counted
only in the directed phase); the NI flit port, the network and the top level with the link
layer on.

Formal (``make formal``): ``link_receiver.sby`` and ``link_sender.sby`` prove the properties of
``ori_link_receiver_sva_chk`` and ``ori_link_sender_sva_chk`` by k-induction (smtbmc with
yices, depth 4), and ``link_pre_det.sby`` the rule of the sender's detector
(``ori_link_pre_sva_chk``, depth 2); each property is also run as a concurrent assertion in
every link-pair test and, for the receiver, in ``formal_sva_link_receiver``.

ori_link_receiver (``link_receiver.sby``, task ``hub``)
  Sensor hub, every input free (any forward word, any flit, ``hdr_bad_i``, credits due,
  injection). The receiver's state is read from its backward register. ``BwdCode`` (check
  bits of the backward word), ``ExpStep`` (seq advances by ``acc_o``), ``CumStep`` (cumulative
  counts add ``leave_i`` and ``disc_i``), ``GenToggle`` (the generation toggles exactly on a
  NACK: ``LinkErrSeq``, ``LinkErrHdr``, ``LinkErrPl``, or ``LinkErrCtrl`` while not
  dropping), ``NackNext`` (the drop flag's next value), ``AccRule`` (``acc_o`` exactly for a
  current in-sequence flit with a good control codeword, one-hot valid and no mark on an idle
  word, that is neither a header link error nor a payload link error of a flit not poisoned),
  ``EvtKind`` and ``EvtSeq`` (the classification table in its order, with ``exp_seq`` and
  ``rcv_seq``), ``FireRule``; for errors that enter the link (``hdr_poison_i`` free as well):
  ``MarkedHdrAcc`` (a marked uncorrectable header is accepted with no event, whatever the
  payload), ``MarkedPlAcc`` (a marked uncorrectable payload behind a good header likewise),
  ``PoisonPlAcc`` (an unmarked uncorrectable payload of a poisoned flit is accepted with
  ``LinkErrPl``), ``LinkErrNack`` (a header link error and a payload link error of a flit not
  poisoned are still rejected and reported), ``MarkedNoNack`` (after a marked or poisoned flit
  is accepted the generation has not toggled and the drop flag is clear: no NACK),
  ``MarkIdleCtrl`` (a mark on an idle word is a control error); those that read the backward
  register hold in cycles after which no backward injection was armed. Result: PASS (run by
  ``sby`` on ``link_receiver.sby`` after the change).

ori_link_sender (``link_sender.sby``, tasks ``hub_l1`` and ``edge_l2``)
  Sensor hub with lookahead 1 and edge fabric with lookahead 2. Free grants, offered flit, flit
  and control-word injections and backward word; the offer follows the grant by ``Lookahead -
  1`` cycles. A shadow of the sender from the ports, by the document's rules. Assumptions:
  ``GrantWithAvail``, ``OfferFollowsGrant``, ``CredibleCredits`` (a good backward word never
  returns more credits than are out) and ``CredibleAck`` (it never acknowledges a number not
  yet sent in the current attempt, ``seq - ack <= snd - ack``; the document's own check is only
  ``<= hi - ack``, so a word that passes it by an undetected error is outside the proof).
  Properties: ``AvailDecode``, ``WindowBound``, ``PtrOrder``, ``LinkCtrl`` (the link
  register's control codeword as the document's priority loads it, with the marks),
  ``MarkRule`` (the marks of the link register's word are the detector's verdict on its flit
  as offered, for the first sending and every replay, and zero on an idle word, unless the
  control-word injection flipped them), ``LinkFlit``,
  ``EnterDecode``, ``FireDecode``, ``RetryDecode``, ``ReplayDecode``, ``EvtDecode``
  (``LinkErrFail`` in the cycle a count reaches 8 the first time, else ``LinkErrBwd`` for a bad
  word), ``FailedDecode``; lemmas on the sender's state by the document's names (``ack``,
  ``snd``, ``hi``, ``wr``, ``sgen``, counters, cumulative counts, ``rcnt``, ``bcnt``, every
  replay entry in ``ack .. wr`` with its marks equal to the verdict taken when it was
  offered), which close the induction.
  The verdict on an offered flit: in the proof, that of a second ``ori_link_pre_det`` in the
  harness on the sender's detector inputs (the offered flit, any VC offered); the proof's
  synthesis merges it with the sender's own, so the induction no longer has to show the
  sender's decoders (of the 72-bit payload codeword and the header codeword on the edge) equal
  to the checker's statement of the code in every step. That the unit's verdict is the flit
  document's code is ``PreDetRule``, proved once by ``link_pre_det.sby`` for the same two
  configurations (the unit has no state; the two proofs together give ``MarkRule`` against
  the code, as before). In the link-pair tests the checker takes the sender's own verdict and
  checks ``PreDetRule`` on it as well.
  Results: with the checker computing the code's verdict itself (before this split, as
  recorded then), ``hub_l1`` PASS in 201 s and ``edge_l2`` undecided (basecase passed,
  induction TIMEOUT at the 1,200 s limit in three runs). After the split, ``make formal`` on a machine with a load
  average of 21 to 25 on its 8 cores: ``hub_l1`` PASS, 22 s of wall time (26 CPU-s);
  ``edge_l2`` PASS, 22 s (15 CPU-s). Every property of the
  checker, ``MarkRule`` and ``PreDetRule`` among them, ran as a concurrent assertion in the
  link-pair tests run after the split and held: ``link_retry_prelink_edge``,
  ``link_retry_prelink_hub`` and ``link_retry_soak_edge`` PASS (``formal_sva_link_receiver``
  PASS as well); the other link-pair tests were not run again after it.

ori_link_pre_det (``link_pre_det.sby``, tasks ``edge`` and ``hub``)
  Edge fabric (header and 64-bit payload codewords) and sensor hub (32-bit payload), with
  ``link_retry = 1`` as in the sender proof. Any flit, offered or not; reset in the first
  cycle only. ``PreDetRule``: ``{pre_pl, pre_hdr}`` is ``{payload codeword uncorrectable,
  header codeword uncorrectable}`` by the flit document's code (a nonzero syndrome that is no
  column, from the specification's columns in ``ori_link_code.svh``, not the RTL's), and zero
  while no flit is offered. k-induction, depth 2 (a step after the reset).
  Result (``make formal``, same run): ``edge`` PASS, 40 s of wall time (31 CPU-s); ``hub``
  PASS, 5 s (4 CPU-s).

Both proofs were run once against a deliberately wrong copy of the design, not in the
repository (these are deliberate test bugs): a sender that replays from the NACK's number plus
one fails ``SndLemma``; a receiver that treats every word with a good control codeword as
current fails ``EvtKind`` and ``NackNext``. After the split, three more copies in the scratch build
folder (deliberate test bugs, not in the repository): a detector that calls a payload
uncorrectable on a nonzero syndrome of even weight (the parity shortcut, wrong for three or
more flips) fails ``PreDetRule`` in ``link_pre_det.sby`` ``edge`` (basecase, step 1); a
sender that stores zero marks in its entries fails ``EntryLemma`` in ``edge_l2`` (step 3); a
sender whose detector sees the offered flit with bit 0 inverted fails ``EntryLemma`` and
``LinkCtrl`` in ``edge_l2`` (step 3). The first copy also ran ``link_retry_prelink_edge``,
which PASSED on it: that test makes no codeword with an odd-weight syndrome that is no column
(three or more flips in one codeword), so only the proof catches this bug (known-issues list).
The other two were not run in simulation. The same two copies fail the link-pair tests
``link_retry_double_edge``, ``link_retry_replay_edge`` and ``link_retry_soak_edge`` (the
per-cycle comparison with the model).

``formal_sva_link_receiver``
  30,000 cycles on the hub: a stimulus sender that answers the receiver's NACKs after 0 to 3
  cycles, flips 1 to 3 control bits (3 % of cycles) and two payload bits (3 %), sets
  ``hdr_bad_i`` (2 %) and a backward injection (2 %), random credits due, resets under
  traffic; the marks ``pre_hdr`` and ``pre_pl`` set (and encoded) on 4 % of the flit words and
  ``hdr_poison_i`` on 10 % of the cycles. Fails unless flits were accepted (at least 1,000),
  NACKs issued (at least 100), flits of the marked and poisoned cases accepted (at least 5;
  60 in the run after the change) and every receiver event kind seen.

Coverage
--------

``make coverage`` builds every test of ``make test`` with Verilator line coverage and the
covergroups (``--coverage-line --coverage-user``) and runs each test once: the coverage data
comes from the same runs as the test results (``.ci/run`` runs ``make test COVERAGE=1``, then
``make coverage-report``). Verilator's line coverage has a point per block of statements and
one per arm of every ``if``, ``case`` and ``?:``; the arms are counted as branches.
``verilator_coverage`` merges the data of every test; ``dv/coverage/ori_cov_report.py`` counts
each point once however many instances or configurations contain it (covered when any of them
reached it) and reports lines and branches per unit (each ``rtl/`` folder, and each module of
``rtl/ni``; the generated register block is part of ``rtl/regs``) and in total, in
``build/coverage/report.txt``, with every point not covered in ``build/coverage/uncovered.txt``.
It also lists the cover points of this test plan ("Top level", cover point table) from the
covergroups of ``ori_top_cov`` and the bench's own counts (``w_ahead``, ``to_late``), each hit,
partly hit or missed.

Target: 90 % of lines and of branches in total and in every unit (requirements, "Verification
and sign-off"). The target fails below 90 % in total, in a unit not listed in
``dv/coverage/known_below.txt`` (a unit listed there is printed as known below target and is
in the known-issues list), on a test without coverage data (a test that failed to build or
run), on an unparsed line, an exclusion without a reason or matching no point, and on a cover
point of this test plan without data. Exclusions are in ``dv/coverage/exclusions`` (file, line
range, reason: only code unreachable by design). The report counts a point once for every
instance and configuration, so an exclusion (a file and a line range) holds for all of them.

Result of the last whole suite (``.ci/run`` in a fresh clone: ``make test COVERAGE=1`` on
200 tests, then ``make coverage-report``): 809 of 826 line points (97.9 %) and 1,185 of
1,202 branches (98.6 %) in total, 139 points excluded; every unit at or above 90 %, the
lowest ``rtl/ni/ori_ni_mi_rsp_unpack`` (91.2 % of lines, 93.5 % of branches), ``rtl/router``
(91.8 %, 91.3 %), ``rtl/cdc`` (94.4 %, 97.7 %) and ``rtl/ni/ori_ni_si_lite`` (branches 90.0 %);
``dv/coverage/known_below.txt`` lists no unit. Cover points: route 80 of 80 bins, resp 11 of
11, irq 2 of 2, shape 208 of 232, occupancy 1,039 of 1,711, error class 87 of 123 (bins out of
the plan below); ``w_ahead`` and ``to_late`` hit; ``OrderFifoFull`` hit in the SI unit bench.
The run before the exclusions and the tests of this section: 91.1 % of lines and 97.1 % of
branches, eight units below 90 %.

Exclusions (``dv/coverage/exclusions``, each with its reason there):

* Constant functions that the RTL evaluates only at elaboration, for localparams and
  elaboration checks: the SECDED encoder's and decoder's column and row tables and the Hsiao
  check, the MI decoder's table of subordinate routers, the SI write store's source index
  tables, the endpoint index functions of ``ori_network`` and ``ori_noc``, and the functions of
  ``ori_pkg`` from ``clog2_min1`` to ``cfg_is_legal`` and ``secded_data_col``. Their points
  that are hit come from calls of the testbench's classes, not from the RTL; the three
  helpers of ``ori_pkg`` that the RTL calls at run time (``lowest_onehot``,
  ``onehot_to_idx``, ``pl_event``) are counted.
* The default arm of the MI decoder's register write case: a write is applied only without
  ``err``, and register word 3, the one value the other arms do not name, always has ``err``.

Points reached by the tests added in this round (expected values from the specifications):
the SI write store's full order FIFO (``si_order_full_edge``, ``si_order_full_hub``); the MI
event unit's saturating count (``mi_stray_edge``); both pending counts of the SI control unit,
its fence and quiesce (``si_ctrl_events``); the unmapped words of the MI decoder's registers
(``mi_region_edge``). The two saturations are unit-level cases: by reasoning, not checked, the
assembled NIs cannot keep two sources of one kind busy for 16 cycles in a row (the MI's stray
heads arrive over one link; the SI's read answers are at least two cycles apart and its B
answers share the response packer's round robin with R packets).

Figures of a subset, not of the whole suite (``make coverage-report`` on the coverage runs of
``dv/run_test.sh`` with ``ORI_COVERAGE=1``, one build per ``test.f``; the whole suite's
figures come from the next ``make coverage``). Before: 15 tests (``si_wfull_edge``,
``si_random_edge``, ``si_directed_edge``, ``si_pairing_edge``, ``mi_random_edge``,
``mi_directed_edge``, ``mi_timeout_edge``, ``mi_wlast_edge``, ``secded_vectors``, ``top_hub``,
``top_route_parity_hub``, ``top_err_header_hub``, ``top_err_payload_hub``, ``top_timeout_hub``,
``top_saturate_hub``) without exclusions; after: those, ``mi_region_edge``,
``top_err_single_hub``, ``top_err_single_edge`` and the five new tests (``mi_stray_edge``, ``si_order_full_edge``,
``si_order_full_hub``, ``si_ctrl_events``, ``top_route_parity_sweep_hub``) with the
exclusions above.

==========================  ==========================  ==========================
unit                        before: lines, branches     after: lines, branches
==========================  ==========================  ==========================
``rtl/common``              37/51 72.5 %, 41/42 97.6 %  37/37 100 %, 41/42 97.6 %
``rtl/network``             5/7 71.4 %, 0/2 0 %         5/5 100 %, none
``rtl/pkg``                 37/74 50.0 %, 27/38 71.1 %  6/6 100 %, 6/6 100 %
``rtl/top``                 17/23 73.9 %, 8/14 57.1 %   17/17 100 %, 8/8 100 %
``ori_ni_mi_decode``        17/20 85.0 %, 10/10 100 %   17/17 100 %, 10/10 100 %
``ori_ni_mi_events``        5/5 100 %, 3/4 75.0 %       5/5 100 %, 4/4 100 %
``ori_ni_si_ctrl``          4/6 66.7 %, 10/10 100 %     6/6 100 %, 10/10 100 %
``ori_ni_si_wstore``        15/19 78.9 %, 34/36 94.4 %  15/15 100 %, 34/34 100 %
total of the subset         737/838 87.9 %,             713/742 96.1 %,
                            1,020/1,118 91.2 %          1,007/1,076 93.6 %
==========================  ==========================  ==========================

In the subset other units are below the target (``ori_ni_mi_rsp_unpack``, ``rtl/regs``,
``rtl/router``), so ``make coverage-report`` on it fails: their tests are not in it; the last
whole-suite run had them at or above 90 %. Cover points on the subset, before (sensor-hub top-level tests only) and after
(with ``top_err_single_edge``): shape 151 and 207 of 232 bins, occupancy 244 and 810 of
1,711, error class 15 and 61 of 123 (before without ``top_err_single_hub``; that test alone,
with ``+top_inj_bins``, hit 32 of the 36 cross bins of the corrected classes on the hub, and
``top_err_single_edge`` with it added none; the route class 1 bin before, 9 of its 14 bins in
the plan after, with ``top_route_parity_sweep_hub``, the VC1 ones missed); ``OrderFifoFull``
missed before, hit by ``si_order_full_edge`` and ``si_order_full_hub`` after (not in the
top-level runs, whose SI instances the report lists apart). The last whole-suite run (known-issues list) had shape 208 of 232 (every bin in the
plan), occupancy 1,038 of 1,711 (at most 1,282 in the plan), error class 77 of 123 (102 in
the plan).



Mutants
-------

``make mutants`` (``dv/mutants/mutants.mk``, ``dv/mutants/ori_mutants.py``) checks that the
tests find planted faults. The faults are deliberate test bugs, applied only to a copy of
``rtl/`` in ``build/mutants/root``, never to the product. The 30 one-line faults were drawn once
by ``python3 dv/mutants/ori_mutants.py draw`` (fixed seed): a file of the hand-written RTL
drawn with weight equal to its line count (the generated register block, the generated route
table package and the packages, which hold constants only, excluded), then a single-line
statement or ``if`` condition in it that is unique in its file, then an operator kind (a
relation, a logical or bitwise operator, ``+``/``-``, a constant, a negation, the assigned
value stuck at zero) and one of its mutations. Fifteen are in control logic (the assigned
signal or the tested condition names a state, handshake, credit, pointer, count, grant or
error signal) and fifteen in the datapath. The table ``dv/mutants/mutants.tsv`` holds each
mutant's file, line when drawn, original and mutated line, class, the tests run, the result,
the killing test (or the proof or the waiver's reason) and its failing check; its result
columns are written by ``make mutants-update``.

Each mutant is found by its original line (a line that is gone or no longer unique fails the
target) and written into the copy behind a run-time select (``+ori_mut=N``; 0 runs the
unmutated design), so each bench is built once for all its mutants. One build per mutant
was not kept: the bench builds measured here take 30 to 110 CPU-s each (``ni_inject_edge`` 45,
``router_random_edge_r5`` 106, ``mi_random_edge`` 98), so 30 builds cost more than the whole
target with one build per bench. A mutant runs its unit's tests in order (the cheapest unit
bench that reaches it first; the network or top-level tests where no unit test reaches it)
until one fails by a check. The unmutated copy runs the first test of each mutant and every
killing test, and must pass. A test ended by the time limit (five times the unmutated run) does
not kill. A mutant listed as proved runs eqy on its unit with and without the mutant
(``dv/mutants/eqy``); a waived one (at most two) still runs its tests. The target fails on a
survivor that is neither proved nor waived, on a mutant that cannot be applied or run, and on
an unmutated run that fails.


Seeds
-----

``make seeds`` (outside CI; ``dv/mutants/mutants.mk``) runs each random test on its committed
seed and on 20 further seeds (101 to 120), from the random initial state of ``make test``, and
fails on any failure; ``SEED_TESTS``, ``SEED_FIRST`` and ``SEED_COUNT`` choose, and
``build/seeds/seeds.txt`` lists the result per test. The committed seeds are unchanged.
Every bench drives its resets as levels from power-up: high at time zero and falling before
the first clock edge (100 ps; 1 ps to 1 ns in the clock-crossing, register-top and cell
benches, which did so already), so that every asynchronous reset and reset synchronizer sees
its falling edge whatever the initial state. Before, most benches held the resets low from
time zero, so with a random initial state a reset could see no falling edge, the reset
synchronizers could start unreset, and the assertions of the first clock edge sampled random
state on seeds other than the committed ones (found in runs of the top-level tests before
this change, not repeated here: the APB crossing's ``CfgPreadyInAccess`` and
``ReqRisesWithAckLow``, ``EpSideResetWithPins``, the CDC FIFO pointer assertions).

Result of the last ``make mutants-update`` (``dv/mutants/mutants.tsv``), on the merged RTL:
28 killed, 1 proved (24: ``ori_link_tx``'s default ``fwd_o = '1`` is overwritten field by
field except the link word's ``lnk`` field, which ``ori_link_tx`` carries only with
``cfg.link_retry = 0``, where it is driven 0 and read by nothing; eqy proves the wrapper's
outputs, flit and valid, equal), 1 waived (14: the reset value of ``ori_cnt_node``'s
``rd_done_q`` is read only at the first edge after reset, where ``count`` is 0 from the reset
control register, so no test can see it; reasoned from the register specification, not
proved by eqy), none survived. Three mutants were drawn on lines that changed before the
merge (10 and 19 in their spacing only, 28 in the router's clock-gate enable, rewritten from
registers): each was moved onto the same term of the new line with the same operator change
(28: ``|port_busy`` to ``&port_busy`` in the busy term of the hysteresis load) and rerun.
Eight mutants survived the unit tests of the first run and are killed by tests added for them
or by tests added to their unit's list: ``si_reset_events_edge`` (3), ``si_fence_epoch_edge``
(15, 23), ``si_fence_rd_edge`` (16), ``router_gating_stall_edge_r5`` (28),
``router_perf_edge_r0`` (19, a router with absent ports), ``mi_region_edge`` (20),
``top_timeout_hub`` (25, the timeout tick register of ``ori_noc_ni``). The killing checks are
the benches' scoreboards and protocol checkers and the RTL's own assertions; none is a time
limit. The class column is the draw's: it drew 15 lines from its control pattern and 15 from
the rest, and some of the latter are control logic by reading (16, 23, 28, 29: timers, the
clock-gate enable, the timeout state), so at least half of the table is control logic.

CPU time of ``make mutants`` (measured with ``/usr/bin/time`` on this shared machine under a
load of 20 to 30 on 8 cores): 1,454 CPU-s (24 CPU-minutes; 1,802 s wall at ``JOBS=3``) for a
run from an empty build folder with the test lists of that run (12 simulator builds, the
sensor-hub top-level build among them); the lists since add the ``router_perf_edge_r0`` build
and the new SI and router tests (runs on existing builds), and the last runs reused the
builds of that run (514 CPU-s). On the merged RTL, a run from an empty build folder took
1,367 CPU-s (423 s wall at ``JOBS=6``) and a rerun on its builds 214 CPU-s. The budget of
about 15 CPU-minutes set for this target is not met; the builds take most of it, the
top-level build for mutant 25 the largest part.

Results of ``make seeds`` as far as it ran (seeds 101 to 120, ``JOBS=3`` at ``nice -n 10``):
``cdc_apb_100_500``, ``cdc_fifo_400_500``, ``fifo_random``, ``network_traffic_hub``,
``router_random_edge_r0``, ``router_random_edge_r5``, ``router_random_hub_r0``,
``rr_arb_random``: 20 of 20 passed; ``router_random_edgeyx_r6``: the 10 seeds run passed;
``credit_counter_random``: 13 of 20 passed with the reset of its checker falling at the first
falling clock edge, after the first rising one (``CountInRange`` at 5 ns), 20 of 20 after the
checker's reset was made a level from power-up; ``cdc_axi_mi``: 9 of 20 passed, seeds 101,
102, 103, 104, 106, 107, 109, 110, 112, 114, 115 fail the depth check of the AW channel (2 to 7
AW beats taken with the sink stalled, the specification 8; W, B, AR and R full). The cause was
the bench: its drain ended while the W source still owed the bursts of up to 23 AWs taken
(a slow W source had no beat offered at that moment), so the depth phase began with the AW
lead bound nearly used. With the drain waiting for owed beats, ``cdc_axi_mi``, ``cdc_axi_si``
and ``cdc_quiesce_mi_rerequest`` passed seeds 101 to 120 (20 of 20 each, run one by one on
the test's simulator with ``+verilator+seed``, not through ``make seeds``);
``cdc_quiesce_mi_mixed`` passed 9 of seeds 101 to 110 (seed 110 fails its cover of a fence
lift at a reset release, the same before the bench change); ``top_hub``: committed seed passed, seed 101 ended by the
time limit (1,800 s, the committed seed ends in 246 s), undecided. Not run (time): every other
random test of ``SEED_TESTS``, the edge top-level ones among them.

A second ``make seeds`` (``JOBS=2`` at ``nice -n 19`` on a machine shared with the other
builds, on the tree before the bench fixes above and before the link layer was turned on in
the edge fabric; results from its per-run lines, as far as it had run at the time of writing):
committed seed and seeds 101 to 120 passed (21 of 21) for ``cdc_apb_100_500``,
``cdc_fifo_400_500``, ``credit_counter_random``, ``e2e_random_hub``, ``fifo_random``,
``mi_lite_random_hub``, ``mi_net_random_edge``, ``mi_random_edge``, ``mi_random_hub``,
``router_random_edge_r0``, ``router_random_edge_r5``, ``router_random_edgeyx_r6``,
``router_random_hub_r0``, ``router_random_hub_r4``, ``router_random_hub_r5``,
``rr_arb_random``, ``si_random_edge`` and ``si_random_hub``; ``e2e_random_edge`` 11 of 11 run;
``cdc_axi_mi`` 7 of 21 and ``cdc_axi_si`` 14 of 21 (the committed seed among the failures),
the AW depth fault of the bench fixed since (above: 20 of 20 each on the fixed bench). Not
reached by it: ``cdc_quiesce_mi_mixed``, ``cdc_quiesce_si_mixed``, the network tests and
every top-level test on further seeds.
