Architecture
============

The team's architecture for the first release: units, what passes between them, pipelines, clock
domains, memories, ordering, flow control and errors. Signal lists and unit internals belong to each
unit's microarchitecture document in doc/. "The reference paper" is *TPNoC: An Efficient Topology
Reconfigurable NoC Generator* (GLSVLSI 2023). Error handling, the poison bit, the
register map, the status chain and the clock crossing are not in it: they are the team's own
specification, and the documents say so.

1. Configurations and parameters
--------------------------------

One source. The top module ``ori_noc`` takes a configuration struct parameter (``ori_pkg::cfg_t``):
topology kind (MESH, RING, HYBRID), mesh X and Y, ring size, routing (XY, YX, UPDOWN), flit payload
width, AXI address/data/ID/user widths, VCs per message class (1 in this release), VC buffer depth,
the endpoint table (per router: none, MI-AXI4, MI-AXI4-Lite, SI-AXI4, SI-AXI4-Lite), outstanding
limits, CDC FIFO depths and the reset-default address map. ``ori_cfg_pkg`` holds the shipped constants:

.. list-table::
   :header-rows: 1

   * -  
     - Edge-compute (main)
     - Sensor-hub (layout gate)
   * - topology
     - 4x4 mesh, routers 0-15, id = y*4+x
     - ring 0-1-2-3-0 bridged to 2x2 mesh 4-7
   * - routing
     - XY or YX by parameter
     - up-down, table driven
   * - flit payload, AXI data
     - 64, 64
     - 32, 32
   * - AXI ID, address
     - 8, 32
     - 8, 32
   * - VC buffers
     - 3 VCs x 6 flits
     - 3 VCs x 4 flits
   * - managers (MI)
     - routers 0-7, AXI4
     - routers 1, 2 (AXI4), 5 (AXI4-Lite)
   * - subordinates (SI)
     - routers 8-15; 12 and 13 AXI4-Lite
     - routers 3 (AXI4-Lite), 6, 7 (AXI4)

Hybrid: mesh routers 4-7 sit at (x,y) = (0,0), (1,0), (0,1), (1,1); the bridge joins ring router 0
to mesh router 4 through router 4's otherwise unused West port. Routers 0 and 4 carry no endpoint.
The edge placement contains the reference paper's test placement (managers at routers 0 and 1,
subordinates at 15 and 8, section 4.1).

A router has at most one endpoint port; node ID = router index, so DestID and SrcID are
clog2(routers) bits. Width-dependent packed structs (header, flit, link, AXI channel bundles) are
declared once, by typedef macros in rtl/include/, and passed down as type parameters; enums and
fixed-width structs come from packages. Every parameter is checked at elaboration.

2. Units
--------

.. code-block:: text

   ori_noc (rtl/top)
    |- ori_cfg (rtl/regs)       APB4 CDC, PeakRDL register block, status-chain master, interrupts
    |- ori_network (rtl/network) routers and links generated from the topology; unused ports pruned
    |   '- ori_router (rtl/router)  input units, route computation, VC and switch allocators,
    |                               crossbar, output units, error capture, counters, clock gate
    '- per endpoint i
        |- ori_axi_cdc (rtl/cdc)  five async FIFOs (AW W B AR R), reset synchronizers
        '- ori_ni_mi | ori_ni_si (rtl/ni)  AXI4 or AXI4-Lite bridge, packer/unpacker, NI flit port

rtl/common holds FIFOs, arbiters, SECDED and parity, counters and synchronizer cells, rtl/cdc the CDC FIFO;
rtl/tech holds the technology wrappers (1- and 2-port synchronous RAM, clock gate, two-flop
synchronizer) with behavioural models; syn/ maps them to ASAP7.

A write: manager AXI (endpoint clock) -> CDC -> MI: address decode, outstanding table, packer ->
flit port -> routers -> SI flit port -> unpacker, pending-write store, W match -> CDC ->
subordinate. The B comes back on VC0 the same way.

3. Clocks and resets
--------------------

- clk_noc, 500 MHz: network, NIs, register block. clk_ep[i], 400 MHz, one per interface,
  asynchronous to each other. clk_cfg, 100 MHz: APB4.
- Crossings only through common cells: ori_cdc_fifo (gray-coded pointers over two-flop
  synchronizers, power-of-two depth, at least 8; the W FIFO at an MI and the R FIFO at an SI hold
  two whole bursts, see section 6), ori_sync, ori_rst_sync (asynchronous assert, synchronous de-assert),
  and the APB CDC (a four-phase request/acknowledge handshake carrying one APB transfer).
- Active-low asynchronous resets rst_noc_n, rst_ep_n[i], rst_cfg_n, each synchronized in its own
  domain. An endpoint reset, after quiesce (section 9), also resets the NoC side of that interface's CDC
  FIFOs through a synchronized copy; the rest of the fabric keeps running.

4. Flit, link and flow control
------------------------------

- Flit: the reference paper's fields (Table 2: head, tail, VC ID, DestID, SrcID, payload) plus the
  team's poison bit. Header {head, tail, poison, VC ID, DestID, SrcID} is one SECDED (Hsiao)
  codeword; the payload is a second one: (72,64) on the edge fabric, (39,32) on the hub. Every
  flit carries the full header, as in the reference paper.
- The output VC equals the input VC (fixed by class), so a header never changes along its path and
  routers forward codewords as they are, except to set poison or to close a truncated packet (section 8).
- Link, each direction between two ports: forward {flit, one-hot valid per VC}; backward {one
  credit per VC}. The sender's output register is the link register; the receiver uses the flit in
  the cycle it arrives. The one-hot valid picks the buffer and the credit, so credit accounting
  never depends on a header that may be corrupt; the header's VC ID must agree with it.
- Credits per VC: the sender's counter starts at the receiver's depth, is decremented by a grant
  and incremented by a returned credit that can be used in the same cycle (zero bubble). The loop
  is 3 cycles, below both buffer depths, so one VC streams one flit per cycle.
- Message classes (reference paper section 3.3): VC0 responses (B, R), VC1 write data (W), VC2 requests
  (AW, AR). Wormhole with non-atomic VC reuse: an output VC is free again once the previous packet's
  tail has left; a buffer may hold the tail of one packet and the head of the next.

5. Router
---------

Two stages (reference paper section 3.2.2):

- Stage 1, input module: the arriving flit is written into its VC buffer, or bypasses it when the
  buffer is empty. A head flit gets route computation, VC allocation and switch allocation in this
  same cycle. VC allocation is separable: the input stage picks the class's output VC (one
  candidate per class in this release), the output stage is a round-robin arbiter per output VC
  over the input VCs asking for it, and grants only a free VC. Switch allocation is separable and
  input-first: per input port a round-robin among its VCs that hold a routed flit and a downstream
  credit, highest VC priority level first and round-robin among equal ones (all equal by default);
  then per output port a round-robin among the input ports. A head flit's switch request is
  speculative on its VC allocation in the same cycle; non-speculative requests win. Grants and
  the selected flits are registered.
- Stage 2, output module: crossbar (switch traversal), payload correction, credit update and the
  output link register (link traversal).
- The head flit locks the output port and VC in its VC's state; body flits follow; the tail
  releases them.
- Zero-load: 2 cycles per router. Stage 1 is the critical path (link, route, VA, SA, register). The
  header check runs beside route computation on the bits as received: a flit whose header needed
  correction gives up its stage-1 grant and retries next cycle from the corrected copy, so the
  code costs a cycle only on an error.

Route computation:

- Mesh: dimension order, XY or YX by parameter. Node coordinates come from a constant table built
  at elaboration: no divide or modulo on signals.
- Ring and hybrid: table-driven up-down (reference paper section 3.2.2). Per router, table[dest][phase]
  gives the output port, with one parity bit per entry; per input port a phase label: a packet
  that arrived over a down link is in the down phase, a locally injected one starts in the up
  phase. The tables never take a down-to-up turn. They reset to the configuration's default
  tables (a constant package that the C++ reference model generates, committed with its
  generator) and are loaded at boot by the driver through the status chain (section 9). An invalid entry
  or a parity error discards the packet to its tail and logs it (section 8).
- Deadlock freedom: dimension order and up-down are deadlock-free within each VC; the message
  classes are on separate VCs, and the protocol chain request -> write data -> response ends at
  the managers, which always sink responses (section 6).

6. Network interfaces
---------------------

Each NI runs in clk_noc behind its CDC. Its NI flit port holds the class queues, VC and credit
selection, ECC encode (injection), ECC check and per-VC buffers (ejection). The payload layouts are
the NI microarchitecture's; these are fixed here:

- Request, VC2: AW or AR. The head flit holds packet type, tag, len and as many address-channel
  fields as fit (with 32-bit addresses all of them fit one 64-bit flit); more flits if needed.
- Write data, VC1: a head flit (type, tag, beat count, strobe mode), then the beats; a burst whose
  strobes are all full costs no strobe flits; partial strobes travel in extra flits.
- Response, VC0: B is one flit (type, tag, resp). R is a head flit (type, tag, resp) and the
  beats; an RRESP change inside a burst starts a new R packet.
- Bursts: INCR, WRAP (2, 4, 8, 16) and FIXED, 1 to 16 beats, narrow transfers keep their lanes,
  strobes kept. A longer burst, an illegal WRAP, a size above the data width or an INCR crossing
  4 KB is answered by the MI with SLVERR, never enters the network, and is counted as a protocol
  error. A WLAST that disagrees with AWLEN is logged; the burst completes with SLVERR.
- Store-and-forward at the packer: a W packet enters the network only when its whole burst is in
  the MI's W buffer, an R packet only when its beats are in the SI's R buffer. Packets then move at
  one flit per cycle and a slow endpoint never holds a network VC.

MI, an AXI4 subordinate port facing a manager:

- Address decode: 16 regions {base, limit, destination, enable}; lowest index wins; reset values
  from the configuration, reprogrammed by the driver. A miss answers DECERR locally (W consumed,
  R with len+1 beats) after earlier transactions of the same ID.
- Outstanding table: 16 entries, one per transaction (direction, AXI ID, destination, len, timer,
  state). A request whose ID (same direction) is outstanding to a different destination stalls
  until those finish; same ID and destination goes ahead.
- Tag: 4 bits naming an active (direction, AXI ID) at this MI; all outstanding transactions of one
  ID share it. Responses carry the tag and, per tag, return in order (see SI), so each matches the
  oldest transaction of its tag.
- AW and AR go on VC2, W on VC1 in AW order, as AXI4 requires; B and R come back on VC0.

SI, an AXI4 manager port facing a subordinate:

- Outgoing AXI ID = {source, tag} (4 + 4 bits on the edge fabric): one manager's same-ID
  transactions keep one ID at the subordinate, which keeps them ordered, and responses are routed
  back by their ID alone.
- Reads: an AR is issued while fewer than 16 reads are outstanding at the subordinate.
- Writes: AWs always drain from VC2 into a pending-write store, one FIFO per source sized to the
  MI outstanding limit, so it cannot fill. Per source, W packets arrive in AW order; a W packet is
  matched to the oldest pending AW of its source. A W that overtook its AW is held at the head of
  the VC1 ejection buffer until the AW arrives, which it must, since VC2 always drains; then the AW
  is issued (within 16 outstanding writes) and its beats follow.
- AXI4-Lite variants, chosen per interface by the endpoint table. MI-Lite: single beats, ID 0.
  SI-Lite: splits each burst into single transfers with the INCR, WRAP or FIXED address sequence,
  returns one B (the worst response) or each R beat, keeps order with a FIFO of {source, tag};
  an exclusive access gets OKAY, which tells the manager it failed.

7. Latency budget and measurement points
----------------------------------------

Head-flit latency in NoC cycles from ingress to egress interface (reference paper section 4.2): from the
cycle the ingress NI's packer hands the head flit to its flit port to the cycle the egress NI's flit
port hands it to the unpacker. Budget: 2 per router plus 4 for the two flit ports (injection: VC and
credit selection, ECC encode, link register; ejection: ECC check and correction, buffer). Corner to
corner that is 18. CDC, AXI handshakes and store-and-forward are outside this count and are
reported as AXI-level latency. Load figures: uniform random 4-flit packets spread over the three
classes, Bernoulli injection per node, latency from creation (source queueing included) to tail
ejection, on a network bench of the real routers and NI flit ports; streaming utilization at the
endpoint clock on the full top.

8. Errors and reliability
-------------------------

- Every router input and NI ejection port checks header and payload. A single-bit error is
  corrected in place and counted (per port, header and payload counters).
- Uncorrectable payload: the first port that finds it sets poison (re-encoding the header only)
  and logs it; later ports see poison and do not log it again.
- Uncorrectable header on a VC that expects a head flit: the flit is discarded and the VC drains:
  each following flit with a good header is discarded up to and including one with tail set; if a
  good flit with head set comes first, the lost packet was a single flit, draining stops, and that
  flit is processed. Every discarded flit returns its credit. The previous packet still leaving
  that VC is untouched.
- Uncorrectable header in the middle of a packet: the flit goes on as the packet's tail, its header
  rebuilt from the VC's route state with poison set; the route is released and the rest of the
  packet is drained as above.
- Egress NI: a poisoned R beat answers RRESP SLVERR; a poisoned W beat is written with WSTRB 0 and
  the B is SLVERR; a poisoned or truncated packet is completed toward the endpoint (missing R beats
  as SLVERR with RLAST in place, missing W beats with WSTRB 0). A packet whose head-flit payload is
  uncorrectable cannot be attributed: it is discarded and logged; at the SI a discarded AW leaves a
  discard mark in its source's pending-write store so its W packet is drained, and the manager
  side is resolved by the timeout.
- MI timeout: a programmable limit per outstanding transaction, counted on a shared prescaled
  timebase. On expiry the MI answers SLVERR (R: len+1 beats and RLAST), marks the tag to drop the
  late response, and raises the timeout interrupt. A pending drop is retired after a second limit.
- Each router and NI captures its first error until cleared: type, port, VC, syndrome, SrcID,
  DestID, and an overflow bit. Counters saturate.
- Not covered in this release, and documented as such: soft errors on the link's valid and credit
  wires and in control state. Link-level retry comes in the next release.

9. Configuration, status, power and test
----------------------------------------

- APB4 (clk_cfg) -> APB CDC -> a register block generated by PeakRDL regblock from a SystemRDL
  source; the generated SystemVerilog and C header are committed with their generator command.
  Global registers: identification and configuration readback, enables, timeout limit and
  prescaler, interrupt status, enable and test (error, timeout), error summary, error-injection
  control, counter control, quiesce control and status, and a window onto the status chain.
- Status chain: a registered daisy chain from the register block through every router and NI and
  back, one access at a time, addressed by node and offset. Nodes keep their own registers (route
  tables, MI address regions, error logs, counters, injection), so no long wires leave a central
  block. Each node ORs its error flags into a summary that travels the chain to the interrupts.
- Error injection: per router output port and NI injection port, flip a chosen mask of header or
  payload bits, after encoding, in the next or every flit of a chosen VC; flip a route-table parity
  bit.
- Counters per router port: busy cycles (the reference paper's router-utilization probe, section 4.2),
  flits, credit-stall cycles; 32 bits, with enable, freeze and clear.
- Quiesce per interface: qreq_i and qack_o, four-phase, and a register. An MI stops taking AW and
  AR, completes what is outstanding and acknowledges. An SI stops issuing; requests that arrive
  while it is fenced are answered SLVERR (their W drained) so the network never backs up; it
  completes what is outstanding and acknowledges. Then the endpoint may be reset.
- Clock gating: one gate per router (wrapper with test enable), on while any flit or credit
  arrives, a buffer is occupied or an allocation is held, with a short hysteresis; a register
  disables it.
- Scan: scan_mode_i and scan_en_i reach every clock gate and reset synchronizer; in scan mode reset
  synchronizers pass the pin reset and clock gates are on.

10. Top-level ports
-------------------

clk_noc_i, rst_noc_ni; clk_cfg_i, rst_cfg_ni and the APB4 signals (psel, penable, pwrite, paddr,
pwdata, pstrb, pprot, pready, prdata, pslverr); per interface clk_ep_i[i], rst_ep_ni[i] and AXI
channel bundles (request and response structs, arrays over the MIs and over the SIs; AXI4-Lite
interfaces use the same bundles with the unused fields ignored or tied); irq_error_o,
irq_timeout_o; qreq_i[i], qack_o[i]; scan_mode_i, scan_en_i. Ports arrive with their units; none is
a tied-off placeholder.

11. Memories
------------

Every RAM goes through ori_tech_ram_1p or ori_tech_ram_2p (synchronous). Arrays over 4,096 bits map to the
ASAP7 platform's macros in the flow: ``ori_tech_ram_1p`` to the one-port fakeram (no write
mask), ``ori_tech_ram_2p`` to the register-file macro (one read and one write port). The SI
pending-write store on the edge fabric is such an array (two-port: an AW is written while a W
head reads). VC buffers, CDC FIFOs, address regions and route tables are flops.

12. Verification
----------------

- Benches: one per unit; a network bench (routers and NI flit ports, packet traffic, the load
  figures); the top bench (ori_noc with AXI and APB agents).
- Class-based SystemVerilog under Verilator. The fabric's C driver (sw/) runs over DPI and does
  all programming: address map, up-down tables, error injection, interrupt service, error logs.
- The C++ reference model (dv/model) computes routes, up-down tables and their legality, expected
  responses and counter values; scoreboards call it over DPI. Expected values never come from the
  design.
- SECDED is checked for every single- and double-bit error against a NumPy parity-check matrix.
- Test inputs the project writes go in dv/tests/cases/, files taken from elsewhere in
  dv/tests/fixtures/.
