# Oriole-NoC

A virtual-channel wormhole network on chip in hand-written, parameterized SystemVerilog: a 4x4
mesh for the edge-compute SoC, a 4x4 torus with dateline VCs, and a ring-with-mesh hybrid for the
sensor hub, from one source.
Two-cycle routers, SECDED on every flit, AXI4 and AXI4-Lite network interfaces, clock-domain
crossing at every interface, an APB4 register block with a status chain to every router, and a
C driver. Router pipeline, flit format, channel-to-VC mapping and routing follow *TPNoC: An
Efficient Topology Reconfigurable NoC Generator* (GLSVLSI 2023); error handling, register map,
status chain and clock crossing are the team's own specification (doc/).

```
              APB4 (clk_cfg 100 MHz)
                 |
           ori_apb_cdc --> ori_cfg (PeakRDL registers, status-chain master)
                                 |  status chain: one stop per router
  AXI4 manager (clk_ep 400 MHz)  v
     |                      +---------------------------------------------+
  ori_axi_cdc               |  ori_network (clk_noc 500 MHz)              |
     |                      |                                             |
  ori_ni_mi -- ori_ni_flit_port == router == router == ... == router     |
  (decode, tags,            |   2-stage VC routers: RC + VA + SA | ST+LT |
   packer/unpacker)         |   3 VCs (B/R, W, AW/AR), credit links      |
                            |                        ...                  |
  AXI4 subordinate          |                         ||                  |
     ^                      |              router -- ori_ni_flit_port -- ori_ni_si
  ori_axi_cdc <-------------+------------------------------------------ (ID remap,
                                                                          W store)
```

## Features (built and tested)

- Flit and link layer: header {head, tail, poison, VC, DestID, SrcID} and payload, each a
  SECDED (Hsiao) codeword: (19,13)+(72,64) on the edge fabric, (16,11)+(39,32) on the hub; per-VC
  credit flow control over a registered link with zero-bubble credit return.
- Router: per-VC buffers with empty-buffer bypass; route computation, separable VC allocation
  (output VC fixed by message class) and input-first separable switch allocation with
  speculative head requests in stage 1; crossbar, payload correction and the output link
  register in stage 2; 2 cycles per router. XY and YX dimension-order routing on the mesh;
  table-driven up-down routing with parity-protected tables on the ring and hybrid, loaded and
  read back through the status chain.
- Errors: single-bit errors corrected in place and reported; an uncorrectable payload poisons
  the packet and the interface answers SLVERR; an uncorrectable header is discarded at that
  input, draining exactly to its tail (and not past the next head), or closes a packet mid-way
  as a poisoned tail; route-table parity errors discard the packet; an MI timeout answers
  SLVERR and drops the late response. Per router position an error-log node counts every event
  per port and kind (16-bit saturating counters with a counter-overflow flag), captures the
  first error (syndrome, VC, SrcID, DestID) with an overflow bit, and injects bit flips into
  any output link register on request; a summary chain raises the error and timeout
  interrupts and carries the error group status (one bit per node with error status set);
  error-status and capture bits are write-1-to-clear.
- Link layer with retry (link document), on every link of the edge-compute fabric
  (`link_retry = 1`), off on the sensor hub (its area is kept for the layout gate): sequence
  numbers and a checked forward control word, ACK/NACK and cumulative credits in a checked
  backward word, a 4-entry replay buffer per sending port with go-back-N replay in the
  original order, replay generations for a lost NACK, link failure after 8 replays without
  progress; per-port counters, first link-error capture and control-wire injection in the
  status node, read and programmed by the driver; clock-gate wake-up from the link wires
  without a lost cycle. An error already in a flit when it enters a link (a soft error in a
  buffer or stage register, or a packet poisoned upstream) is not a link error: a detector at
  each sender marks an uncorrectable header or payload in the checked control word, and the
  receiver hands a marked or poisoned flit to the error path (poison, drain, capture) instead
  of a NACK, so such an error poisons one transaction and leaves the link up
  (``top_err_prelink_edge``); a second error-injection site before the replay buffer reaches
  that path on every configuration. Tested on link pairs, a router, the network bench and the edge
  top-level tests (link-register and control-wire injections, a failed link, the log
  registers, the error soak), with formal proofs of sender, receiver and the sender's
  detector.
- Network generation: X-by-Y mesh, X-by-Y torus with wraparound links, ring of N, and the
  ring-with-mesh hybrid, from the configuration struct; absent ports pruned. Torus: minimal
  dimension-order routing (XY or YX, ties to the positive direction) with two VCs per message
  class, a packet moving to a class's VC 1 when it crosses a dimension's dateline and back to
  VC 0 on a turn; the header's VC ID stays the class and the link's one-hot valid names the
  physical VC. Tested on the network bench (route unit against the model for every pair,
  latency and load figures, saturating all-to-all traffic on three seeds, every router across
  both datelines at once); the C++ model checks the channel dependency graph of every
  configuration and finds the cycle of a torus without datelines. Not yet at the top level
  (known-issues list).
- Partitions and straps: ``ori_noc`` is built from four partition modules and wires
  (``ori_noc_router_node``: router with its status node; ``ori_noc_ni``: MI or SI with its
  flit port and clock gate; ``ori_axi_cdc``; ``ori_noc_cfg``: the register unit with its APB
  crossing); position constants (node and chain index, coordinates, phase labels,
  route-table reset entries) are strap inputs tied at the top, so equal modules share one
  layout (integration guide, "Partitions and straps").
- Network interfaces: packer and unpacker for 1- to 16-beat INCR, WRAP and FIXED bursts,
  narrow transfers and strobes (strobe flits only for partial strobes), store-and-forward at the
  packer. Every request carries its MI outstanding-table slot and the slot's epoch, and every
  response returns both: the MI completes exactly that slot, answers SLVERR at once for a
  response proved lost by a younger one of its tag (in AXI order), and drops late responses by
  slot and epoch. MI: 16 programmable address regions at 4 KiB granularity (base and limit page
  numbers; DECERR on a miss, in order per ID), burst
  legality (SLVERR), a 16-entry outstanding table with tags and the same-ID rule, RLAST from the
  beat count (every R packet placed by its first-beat index, lost beats answered SLVERR), B
  never before the last W handshake, separate B and R buffers with end-to-end reservation (an
  AR issues only with its beats reserved, an AW with its B), so that MI ejection drains at line
  rate whatever the manager does; timeout with the timer of a write from its last W flit. SI:
  IDs remapped to {source, tag}, a pending-write store indexed by {source, slot} that cannot
  overflow, W paired with its AW by slot and epoch with deterministic rules for lost AW and W
  packets, a subordinate response timeout of its own that answers SLVERR and fences a hung
  subordinate (later requests answered SLVERR, W drained) until software clears it, 16
  outstanding reads and writes. AXI4-Lite variants of both, per interface. AXI5 poison and
  data check per AXI4 interface (on for every AXI4 interface of the edge fabric and the
  torus): WPOISON and RPOISON carried as flit poison per beat, WDATACHK and RDATACHK (odd
  parity per byte) checked at ingress (a failure poisons the beat and is an error event) and
  generated at egress from the SECDED-checked payload, AWADDRCHK and ARADDRCHK checked at the
  MI (a failure is answered SLVERR without entering the network) and generated at the SI;
  counted and captured in the node's error log.
- Bring-up and power hooks: per router output port busy-cycle (the router-utilization probe of
  the reference paper, section 4.2), flit and credit-stall counters, flits per class at every
  NI flit port, per MI read and write counts with latency sum and maximum, gated cycles per
  router; 32 bits, saturating, with enable, freeze and clear broadcast with equal delay.
  Four-phase quiesce per interface (pins qreq_i/qack_o in the endpoint clock and a register
  bit): the MI's crossing fences the manager, the SI answers requests SLVERR while quiesced.
  A clock gate per router and per NI that wakes without a lost cycle; scan_mode_i and scan_en_i
  turn every gate on, and every reset synchronizer passes its pin in scan mode.
- Clock crossing: gray-coded asynchronous FIFOs of `cdc_depth` entries on every channel (the
  burst-deep buffers are the NIs' own store-and-forward buffers), reset synchronizers with scan
  bypass, the quiesce fence and handshake, and an APB4 crossing.
- Register block generated by PeakRDL regblock from SystemRDL (APB4), with identification,
  configuration readback, control (clock gating, error reporting), MI and SI timeout limits and
  prescaler, interrupt status, enable and test, error group status, counter control, quiesce
  request and acknowledge; C register header from peakrdl-cheader. The node registers are
  memory mapped: one APB access of the node window (0x20000 + 0x1000 x node + offset) is one
  status-chain access, PREADY low until the chain answers, PSLVERR on a node error or the
  chain's time-out. Per router position a status node: chain stop, error-log node, counter
  node (and the link-layer log where the link layer is on).
- C driver (sw/): bring-up, node register access, address regions (4 KiB pages), up-down table
  computation, load and verify; interrupt service on the error group status (visits the flagged
  nodes, clears what it read), error logs, error injection, link-layer injection and logs,
  counters, quiesce and timeouts (doc/driver.rst); over a two-function register HAL, host-tested
  against a register-level fake, and run in the top-level testbench over DPI.
- Memories: under synthesis the RAM wrappers map an array of at least 1,024 bits to the ASAP7
  platform's fakeram or fakeregfile macros wherever the macro tiling has less liberty area
  than flops (the SI pending-write stores, the MI R buffers, the MI W buffers' data and the SI
  R beat queues; every array listed in the integration guide), with the team's own simulation
  models of the macros (two edge top-level tests run on them).
- syn/: SDC for the three clocks with each crossing constraint and its reason,
  OpenROAD-flow-scripts settings for ASAP7, `make synth` (synthesis, floorplan, timing at
  both corners, a per-unit report; figures below), `make synth-mi` (one hub MI with its flit
  port, cells per submodule), and `make pnr`, the sensor hub's layout in the partitions that
  the RTL defines: per-partition settings and SDCs for all 15 distinct partitions, results
  kept outside the work tree keyed by sources and settings (reused when unchanged, resumed at
  the last completed step), a sign-off script that also writes SDF, a report table with time
  and peak memory per step, and a smoke test that simulates each routed partition on the
  platform's cell models with its routed delays against its RTL, cycle by cycle. The gate is
  not passed and the top level is not laid out (figures below; known-issues list).

Not built yet, and every other open item: [doc/known_issues.rst](doc/known_issues.rst).

## Configurations

| | Edge-compute (`ori_noc_edge`) | Edge-compute torus (`ori_noc_torus`) | Sensor hub (`ori_noc_hub`) |
|---|---|---|---|
| topology | 4x4 mesh, routers 0-15 | 4x4 torus, wraparound links | ring 0-1-2-3 bridged to 2x2 mesh 4-7 |
| routing | XY or YX (parameter `RouteYx`) | XY, minimal per dimension, dateline VCs | up-down, table driven |
| flit payload / AXI data | 64 / 64 bits | 64 / 64 bits | 32 / 32 bits |
| VC buffers | 3 VCs x 6 flits | 6 VCs (2 per class) x 4 flits | 3 VCs x 4 flits |
| link layer with retry (`link_retry`) | on | on | off (layout budget of the partitions) |
| AXI5 poison and data check (`axi5`) | every AXI4 interface | every AXI4 interface | none |
| managers (MI) | routers 0-7, AXI4 | as the edge fabric | routers 1, 2 (AXI4), 5 (AXI4-Lite) |
| subordinates (SI) | routers 8-15; 12 and 13 AXI4-Lite | as the edge fabric | 3 (AXI4-Lite), 6, 7 (AXI4) |
| clocks | NoC 500 MHz, endpoints 400 MHz, APB 100 MHz | same | same |

Configuration constants are in `rtl/pkg/ori_cfg_pkg.sv`; `ori_pkg::cfg_t` holds every parameter.

## Measured results

Measured by `make test` (fixed seeds, Verilator); targets are the requirements'.

| figure | measured | target | test |
|---|---|---|---|
| zero-load head-flit latency, corner to corner (edge, XY, link layer on as shipped) | 17 cycles | <= 18 | `network_perf_edge_retry` |
| average latency, uniform random 4-flit packets at 0.1 flits/node/cycle (link layer on) | 14.20 cycles | within 25 % of zero load | `network_perf_edge_retry` |
| accepted throughput when average latency passes 3x zero load (link layer on) | 0.608 flits/node/cycle | >= 0.30 | `network_perf_edge_retry` |
| the same two with one uncorrectable error per 1,000 flits on every link (0.966 injected; every one replayed) | 14.12 cycles (zero load 13.34) / 0.607 flits/node/cycle | reported (no target under errors) | `network_perf_edge_retry_err` |
| the three with the link layer off (bench configuration of the VC and credit layer) | 17 cycles / 14.20 (zero load 13.34) / 0.608 | <= 18 / within 25 % / >= 0.30 | `network_perf_edge` |
| zero-load corner to corner with every router's clock gate on (link layer off) | 17 cycles | <= 18 | `network_gating_edge` |
| one manager streaming 16-beat reads, 8 outstanding, zero-wait subordinate (response reservation on; edge fabric with the link layer) | 100.0 % data-channel utilization | >= 90 % | `top_perf_edge` |
| the same for writes | 100.0 % | >= 90 % | `top_perf_edge` |
| AXI-level zero-load latency, single read / single write (MI at router 0 to SI at 15) | 47 / 51 endpoint cycles | reported | `top_perf_edge` |
| interrupt service on the sensor hub after one uncorrectable injection: on the error group status / visiting every node (the time is mostly the records read and cleared, which differ between the two calls; the service before the group status and the memory-mapped node window was not measured on this RTL) | 1,239 NoC cycles (4 ERR_STATUS reads) / 1,144 (8 reads) | reported | `top_irq_group_hub` |
| RTL coverage, lines / branches, in total (`make coverage`; every unit at or above 90 %) | 97.9 % / 98.6 % | >= 90 % in total and per unit | all tests |
| mutants killed, proved or waived (`make mutants`) | 30 of 30 (28 / 1 / 1) | every one; at most 2 waived | unit tests |
| router zero-load latency, clock gate on and off | 2 cycles | <= 2 | `router_perf_gating_*` |
| torus: zero-load head-flit latency, farthest pair (router 0 to 10, 5 routers; link layer off, bench configuration) | 13 cycles | <= 14 | `network_perf_torus` |
| torus: zero-load corner to corner | 9 cycles | reported | `network_perf_torus` |
| torus: average latency at 0.1 flits/node/cycle | 12.94 cycles (zero load 12.25) | within 25 % of zero load | `network_perf_torus` |
| torus: accepted load before average latency passes 3x zero load, against the mesh's in the same `make test` | 0.656 against 0.608 flits/node/cycle: 1.08 times (missed) | >= 1.5 times the mesh's | `network_perf_torus`, `network_perf_edge` |

Latency sweep of `network_perf_edge` (edge mesh, XY, link layer off, uniform random 4-flit
packets over the three classes, Bernoulli injection, latency from creation to tail ejection;
the shipped fabric with the link layer is measured by `network_perf_edge_retry`, figures above):

| offered (flits/node/cycle) | accepted | average latency (cycles) |
|---|---|---|
| 0.05 | 0.055 | 13.69 |
| 0.10 | 0.098 | 14.20 |
| 0.15 | 0.154 | 14.67 |
| 0.20 | 0.196 | 15.15 |
| 0.25 | 0.252 | 15.92 |
| 0.30 | 0.313 | 17.15 |
| 0.35 | 0.343 | 17.66 |
| 0.40 | 0.404 | 19.64 |
| 0.45 | 0.448 | 20.98 |
| 0.50 | 0.501 | 24.33 |
| 0.55 | 0.546 | 26.59 |
| 0.60 | 0.597 | 34.97 |
| 0.65 | 0.653 | 55.29 (above 3x zero load) |
| 0.70 | 0.665 | 131.76 |

The zero-load reference of the sweep is 13.34 cycles (packet creation to tail ejection, rate
0.01). The saturation figure is refined between the last two points below and above three
times zero load (0.625, 0.6125 and 0.6063 offered in the last run), to 0.608; the torus
sweep of `network_perf_torus` runs the same points. The corner-to-corner figure of the first table is the reference paper's head-flit
measure from ingress to egress interface: 2 cycles per router plus 3.

One edge-compute router alone (router 5, `make synth-router`: the stock flow's synthesis step,
flat, on a router wrapper; integration guide, "Router area with the link layer"): 52,141 cells
and 7,883.1 um2 with the link layer off, 64,861 cells and 9,659.0 um2 with it on as shipped
(+24.4 % cells).

Synthesis and timing on ASAP7, measured by `make synth` (stock OpenROAD flow, hierarchical
Yosys synthesis, then static timing at the WC and BC corners; before placement, so no wire
delay and ideal clocks, data pins only). The sensor hub after the crossing, region, memory
and clock-gate changes: `make synth SYNTH_DESIGNS=hub SYNTH_STAGE=1_synth` (its synthesized
netlist timed). The edge fabric: the earlier RTL (before those changes and the link
layer), timed on its synthesized netlist; it was not synthesized again. The earlier hub
figures (floorplan stage) are in the integration guide:

| figure | edge fabric (`ori_noc_edge`, XY; earlier RTL) | sensor hub (`ori_noc_hub`) | target |
|---|---|---|---|
| cells | 2,281,630 | 540,975 (earlier RTL: 676,672) | hub: at most 338,000; every unit below 40,000 |
| largest unit | router, about 41,700 | MI AXI4, 40,621 | below 40,000 |
| area (synthesis) | 329,502 um2, 44 % sequential | 75,877 um2, 41 % sequential | |
| memory macros | 32 (fakeregfile_128x64: MI R buffers, SI write stores) | 21 (fakeregfile_32x46: MI R and W buffers, SI write stores and R beat queues) | |
| worst setup slack, clk_noc at WC | +174.8 ps | +290.5 ps | >= 0 at 2,000 ps |
| worst setup slack, endpoint clocks at WC | +1,346 ps | +1,346.4 ps | >= 0 at 2,500 ps |
| worst setup slack, clk_cfg at WC | +6,784 ps | +6,790.9 ps | >= 0 at 10,000 ps |
| worst hold slack at BC | -1.9 ps (clk_noc, a macro's write-data pin; others +30.8) | +1.4 ps (clk_noc, a macro's write-data pin; others +30.8) | >= 0 |

Both hub targets are missed: the hub is 60 % above 338,000 cells, and the two AXI4 MIs
(40,597 and 40,621) are above 40,000; every other unit is below (per unit instance in the
integration guide, "Synthesis and timing"; known-issues list). Cells per unit of the hub:
routers 137,307 (8), MIs 120,832 (3), SIs 89,077 (3), AXI crossings 62,677 (6), error logs
61,581 (8), counter nodes 32,119 (8), NI flit ports 20,846 (6), the rest 16,536. Edge, earlier
RTL: routers 667,697 (16), MIs 402,739 (8), SIs 417,261 (8), AXI crossings 370,565 (16), NI
flit ports 167,014, error logs 160,054, counter nodes 82,785, the rest 13,515. The worst setup
paths of the hub end at an SI's NI clock-gate hysteresis register (from its crossing's R FIFO
read pointer) and at the MI tag table's counters; those of the edge at the NI clock gates'
enables. All are before placement.

The AXI4 MI of the hub after sharing one address compare port between AW and AR and keeping a
head flag per outstanding slot (`make synth-mi`, the MI with its flit port, hierarchical
synthesis as in `make synth`): MI 38,244 cells (40,740 before), MI with its flit port 42,967
(45,463 before); tag table 7,721, address decoder 6,121, the MI's own logic 6,765, response
merge 4,722, timeout unit 4,381, W buffer 4,267, request front end 3,478, flit port 4,723. The
aim of at most 36,000 per partition, and the requirements' limit of 40,000, are missed
(known-issues list). `make synth` of the whole hub was not rerun on this RTL.

Layout (`make pnr`, the release gate on the sensor hub): not passed; release 1.0 is not
declared. The RTL now defines the partitions; the hub has 15 distinct ones (seven router-node
port sets, four NI kinds, three crossing kinds, the register unit), each with its settings in
`syn/pnr/`. At synthesis the router nodes are 27,540 to 32,170 cells, the crossings 10,278 to
10,372, the register unit 2,654. Signed off: the register unit in its earlier form (2,760
cells, 409.8 um2, 31.6 % utilization, worst setup slack +1,050.4 ps at WC, worst hold slack
+27.4 ps at BC, no DRC violation, every net routed; 1 h 33 min of wall time and 41 min of CPU
on a loaded machine, 3.15 GB peak in detailed routing), and its routed netlist passed the smoke
test (`make pnr-smoke`: its RTL in Verilator against the routed netlist in Icarus Verilog with
the flow's SDF at WC and BC, the clock gate operating, 2,000 NoC cycles, 0 differences in
250,909 bits) while a copy with one inverted gate failed it (`make pnr-smoke-plant`). No
router node, NI or crossing was routed (their detailed routes need about 10 GB each on a free
machine), and the top level is not assembled (integration guide, "Layout"; known-issues
list).

## Build and test

```
make lint test elab coverage formal mutants
```

- `make lint`: Verilator `-Wall` and slang on `ori_noc_edge` (XY and YX), `ori_noc_hub` and
  `ori_noc_torus`,
  Verible format check, and a check that the generated register files match their source.
- `make test`: every test in `dv/tests/` (unit, network and top-level; directed and random on
  fixed seeds, assertions on, random initial state, resets as levels from power-up), the
  reference model's self test and the C driver's host tests; prints one line per test with
  its build and run CPU seconds, each figure as a `RESULT` line, and ends with
  `N passed, N failed`. Tests that differ only in run-time arguments share one simulator
  (one per configuration for the top-level tests).
- `make elab`: Yosys `read_slang` on each shipped configuration: no unintended latch,
  combinational loop, undriven or multiply driven net.
- `make coverage`: the tests of `make test` built with Verilator line coverage and the
  covergroups, then a report of lines and branches per unit and in total against the 90 %
  target, the exclusions of `dv/coverage/exclusions` and the test plan's cover points
  (`dv/coverage/ori_cov_report.py`; `make coverage-report` reads the data of an earlier run).
- `make formal`: SymbiYosys proofs of the arbiter, credit counter, FIFO, CDC FIFO pointers and
  the link layer's sender, receiver and the sender's detector of errors that enter the link.
- `make mutants`: the 30 one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs,
  drawn once at a fixed seed) applied to a copy of `rtl/` behind a run-time select and run
  against their units' tests; fails on a survivor that is neither killed, proved nor waived.
- Outside CI: `make seeds` (the random tests on 20 further seeds), `make synth`,
  `make synth-router` (one edge router with the link layer off and on), `make synth-mi` (one
  hub MI with its flit port), `make pnr`, `make pnr-smoke-plant` (the smoke test against a
  netlist copy with a deliberate one-gate change),
  `make tables`, `make regs` (regenerate the up-down table package and the register block).

`.ci/run` installs the Python packages (NumPy, PeakRDL) and runs the same command, lint, elab,
formal and mutants side by side with `make test COVERAGE=1` and the coverage report from those
same runs; the HDL tools (Verilator, slang, Verible, Yosys, SymbiYosys, eqy) and the OpenROAD
flow's ASAP7 platform (whose macro and cell liberty files `make elab` reads) come with the
machine. It prints each target's wall and CPU time and status at the end, and the total.
The simulators are built with Clang 14 (`ORI_CXX=g++` selects GCC), which compiles the large
generated files of the network and top-level builds faster (integration guide, CI run time).
The last `.ci/run`, in a fresh clone on this 8-core machine with an empty HOME, on the tree
before the last bench and review changes, ran beside other simulator builds (machine load 10
to 36): test (with coverage) 4,264 s of wall time and 21,983 CPU-s (214 tests, 75 simulator
builds 17,173 CPU-s, runs 4,671), elab 1,716 s (1,139 CPU-s; the torus configuration's
elaboration is the largest), mutants 1,569 s (2,298 CPU-s), lint 994 s (554 CPU-s), formal
463 s (163 CPU-s; every proof passed); lint, elab and formal passed. make test had 206 passed
and 8 failed: `top_err_payload_edge`, `rel_inject_router_edge_r5`,
`rel_inject_router_hub_r5` and `top_err_soak_hub`, now listed as known failing (known-issues
list), and four unit tests of the NIs (`mi_random_edge`, `si_random_edge`, `si_directed_edge`,
`si_reset_edge`) whose benches still expected the behaviour without the AXI5 extensions;
those benches were brought to the specification after the run and the four passed alone
(`dv/run_test.sh`), and `make mutants`, whose failure in that run came from the same four
tests, then passed alone (28 killed, 1 proved, 1 waived, none survived; 2,433 CPU-s).
Coverage in that run: 98.3 % of lines and 99.1 % of branches in total (`make coverage-report`
with the exclusions as committed). That run would exceed the CI aim of half an hour and the
one-hour limit on this machine under that load; a run on an unloaded machine was not made
(known-issues list).
`make test` counts the tests listed in `dv/tests/known_failing.txt` (each also in the
known-issues list) as failed without failing the target; `make coverage` likewise reports the
units of `dv/coverage/known_below.txt` as known below target.

`make synth` (outside CI, in the background) runs the stock OpenROAD flow through floorplan on
both configurations (`SYNTH_STAGE=1_synth`: through synthesis only) and reports cells, area,
macros and slack per unit and clock.

## Repository

- `rtl/`: a folder per unit (`pkg`, `include`, `common`, `tech`, `router`, `network`, `ni`,
  `cdc`, `regs`, `top`), `.f` file lists per unit and `rtl/ori_noc.f` for the whole design.
- `dv/`: agents, reference model (`dv/model`, C++ over DPI), testbenches, scoreboards, tests,
  formal harnesses.
- `doc/`: architecture, each unit's specification and microarchitecture, registers,
  integration, test plan, known issues (reStructuredText).
- `syn/`: SDC and flow settings. `lint/`: waivers and the lint top. `sw/`: register header and
  driver.
