C++ reference model
===================

``dv/model`` is the reference model that tests compare the design with. It is written from the
specification (architecture, flit and router documents), never from the RTL, and is reached
from SystemVerilog tests over DPI-C.

Configurations
--------------

The model describes the configurations itself (it does not read the RTL packages). Indices 0
to 2 match ``ori_cfg_pkg::cfg_by_index``; 3 is a test-only ring; the edge-compute torus, index
3 of ``ori_cfg_pkg::cfg_by_index``, is the model's index 4 (the network bench maps its
configurations 6 and 7 to it, ``ori_net_cfg_pkg::model_index``), and 5 is the same torus with
YX order (a configuration of the route-unit bench only):

=====  ===================================================================================
index  configuration
=====  ===================================================================================
0      edge-compute, 4x4 mesh, XY
1      edge-compute, 4x4 mesh, YX
2      sensor hub: ring 0-1-2-3 bridged (0.South to 4.West) to 2x2 mesh 4-7, up-down
3      test ring of 6 routers (East to i+1, West to i-1), up-down, endpoints at every router
4      edge-compute torus, 4x4 with wraparound links, XY, two sub-VCs per class
5      torus 4x4, YX, two sub-VCs per class
=====  ===================================================================================

Up-down tables
--------------

Root: router 0 (ring and hybrid). Levels are breadth-first distances from the root. A link
between ``a`` and ``b`` is *up* from ``a`` to ``b`` when ``b`` has the lower level, or the same
level and the lower router index; the other direction is *down*. A legal path is zero or more up
hops followed by zero or more down hops (reference paper section 3.2.2: no turn from a down link
to an up link). For each router, destination and phase the table gives the first hop of a
shortest legal path (ties: lowest output port number); phase down allows only down hops. An
entry with no legal path is invalid. The phase label of an input port is *down* when the link
into it is travelled downward, *up* otherwise; the local port is up.

Legality check (``ori_model_check_tables``): no entry takes a down-to-up turn given its input
phases, every destination with an endpoint is reached from every endpoint by following the
table, and the channel dependency graph of the table routes is acyclic.

Generator
---------

``ori_gen_tables`` writes ``rtl/pkg/ori_route_tbl_pkg.sv`` (``make tables``): the default tables
and phase labels of the hub (``RouteTblHub``) and the test ring (``RouteTblRing6``).

DPI functions
-------------

.. code-block:: systemverilog

   import "DPI-C" function int ori_model_num_routers(input int cfg);
   import "DPI-C" function int ori_model_neighbor(input int cfg, input int router, input int port);
   // output port (0..4) of a head flit at router arriving on in_port for dst; -1: route error
   import "DPI-C" function int ori_model_route(input int cfg, input int router, input int in_port,
                                               input int dst);
   // routers on the path src..dst, both included (1 when src == dst)
   import "DPI-C" function int ori_model_path_len(input int cfg, input int src, input int dst);
   // table entry {valid, port[2:0]} as an integer, -1 for dimension-order configurations
   import "DPI-C" function int ori_model_table_entry(input int cfg, input int router,
                                                     input int dst, input int phase);
   import "DPI-C" function int ori_model_in_phase(input int cfg, input int router, input int port);
   // 1 when the tables pass the legality check
   import "DPI-C" function int ori_model_check_tables(input int cfg);
   // zero-load head-flit latency budget of the requirements: 2 per router plus 4
   import "DPI-C" function int ori_model_latency_budget(input int cfg, input int src, input int dst);
   // torus VC step: sub-VC (0, 1) of the output VC of a head at router on in_port with input
   // sub-VC s_in for dst; 0 off the torus, -1 for a route error
   import "DPI-C" function int ori_model_out_subvc(input int cfg, input int router,
                                                   input int in_port, input int s_in,
                                                   input int dst);
   // sub-VC a packet from src to dst is ejected on; -1 without a path
   import "DPI-C" function int ori_model_eject_subvc(input int cfg, input int src, input int dst);
   // datelines the path crosses: bit 0 x, bit 1 y; -1 without a path
   import "DPI-C" function int ori_model_dateline_dims(input int cfg, input int src, input int dst);
   // sub-VCs per class: 2 on the torus, 1 otherwise
   import "DPI-C" function int ori_model_subvcs(input int cfg);

Model internals
---------------

Files: ``ori_model.h`` / ``ori_model.cpp`` (configurations, topology, routes, tables, check),
``ori_model_dpi.cpp`` (the DPI-C functions above, ``extern "C"``), ``ori_gen_tables.cpp`` (the
package generator), ``ori_model_selftest.cpp`` and ``model.mk`` (build rules: ``make model``
runs the self test and checks that ``rtl/pkg/ori_route_tbl_pkg.sv`` is what the generator writes;
``make tables`` rewrites it). A Verilator build that imports the DPI functions lists
``dv/model/ori_model.cpp`` and ``dv/model/ori_model_dpi.cpp`` as sources (``ORI_MODEL_DPI_SRCS``
in ``model.mk``). Everything is built with ``g++ -std=c++17 -O2 -Wall -Wextra -Werror``.

**Configurations.** Each index carries topology, routing, mesh size, ring size and the set of
routers with an endpoint: 0 and 1 the 4x4 mesh with an endpoint at every router; 2 the hub with
endpoints at routers 1, 2, 3, 5, 6 and 7 (none at 0 and 4); 3 the six-router ring with an
endpoint at every router; 4 and 5 the 4x4 torus with an endpoint at every router.

**Topology.** Mesh router ``id = base + y * mesh_x + x`` (base 0 for the mesh, ``ring_size`` for
the hybrid); North is +y, East +x. Ring router ``i``: East to ``i+1``, West to ``i-1``, modulo
the ring size. Hybrid bridge: ring router 0 South and the first mesh router West face each
other. The facing port of North is South and of East is West (and back), except across the
bridge. A port is present when it has a neighbour, the Local port when the router has an
endpoint.

**Dimension order.** XY: East or West while the x coordinates differ, then North or South; YX
the other way round; equal coordinates give Local.

**Torus** (router specification, "Torus route computation"; architecture, "Torus with dateline
VCs"). Router ``id = y * mesh_x + x`` as on the mesh, with wraparound links: East of
``x = mesh_x-1`` is ``x = 0``, North of ``y = mesh_y-1`` is ``y = 0`` (and back), facing ports as
on the mesh. Per dimension of ``k`` routers from ``a`` to ``b``: ``dp = (b - a) mod k``; done at
``dp = 0``, positive (East, North) for ``2 * dp <= k`` (ties positive), else negative; XY or YX
order as on the mesh. VC step (``out_subvc``): a dateline port is East at ``x = mesh_x-1``, West
at ``x = 0``, North at ``y = mesh_y-1``, South at ``y = 0``; the output sub-VC is the input's for
Local, ``s_in OR dateline(o)`` when the output continues the input's dimension and direction
(input West, output East, and so on), and ``dateline(o)`` on injection or a turn. The physical
VC is ``class * 2 + sub-VC``; the class is kept. Walks start on sub-VC 0 at Local.

**Up-down tables.** Levels are the breadth-first distances from router 0 over the links. A link
from ``a`` to ``b`` is up when ``b`` has the lower level, or the same level and the lower index.
The phase label of an input port is the orientation of the link that arrives on it (down when
travelled downward); the Local port, and in the package an absent port, is up. For each
destination with an endpoint the model computes ``dist[router][phase]``, the fewest hops of a
legal path from a router entered in that phase, by relaxing until nothing changes over the
states ``(router, phase)``: from the up phase any link may be taken and the next state's phase is
that link's orientation; from the down phase only down links. The entry at ``router`` for
``phase`` is then Local at the destination, otherwise the lowest port whose hop is allowed and
leads to a state with ``dist`` one less; with no finite ``dist`` it is invalid. A destination
without an endpoint has only invalid entries (a legal path ends in the destination's Local
port), so a packet addressed to hub routers 0 or 4 is a route error at its first router.

**Routing function** (``ori_model_route``): the router specification's route computation. The
phase is the label of the input port; the result is -1 (route error) for an invalid entry, a
destination beyond the router count, an output port that is absent (also a mesh destination
equal to a router without Local port) or equal to the input port, and for an input port that
is absent at the router. A head flit injected at a router for that same router therefore gets
-1 (its Local output equals its Local input). ``ori_model_path_len`` walks the routing function
from ``src`` (Local input, up phase) until Local at ``dst`` and counts routers; -1 for a route
error or a walk longer than the router count. ``ori_model_latency_budget`` is
``2 * path_len + 4``. Every DPI function returns -1 for an argument out of range;
``ori_model_in_phase`` gives 0 (up) on the dimension-order configurations, as
``RouteTblNone`` does in the package.

**Legality check** (``ori_model_check_tables``), for given tables:

1. tables sized for the configuration; every phase label equal to the orientation of its
   input link;
2. no down-to-up turn: for every present input reached over a down link and every destination,
   the entry selected by the input's label is invalid, Local, or a down link;
3. every endpoint reaches every other endpoint by walking the routing function;
4. the channel dependency graph is acyclic: its nodes are the router-to-router channels
   ``(router, output port, sub-VC)``, i.e. (link, physical VC) of one class (classes never share
   a VC and route alike, so one class stands for all), its edges the consecutive channel pairs
   of the walks from every endpoint to every other router, each hop on the sub-VC of the VC
   step (walks that end in a route error contribute the channels they used); a depth-first
   search looks for a cycle. Off the torus every channel is on sub-VC 0, as before.

On the dimension-order configurations there are no tables; items 3 and 4 are checked on the
XY or YX routing function, on the torus with its VC step. The check passes for every model
configuration (edge XY, edge YX, hub up-down, test ring, torus XY and YX); for a torus without
datelines (every hop on sub-VC 0, ``Config::dateline = false``, a self-test configuration, no
switch of the RTL) it reports the cycle of the wraparound rings from four routers per dimension
up (with three, a minimal path takes one hop per dimension and no ring channel waits on another,
so there is no cycle to report). ``ori_gen_tables`` refuses to write the package when its tables fail
the check.

**Generated package.** ``ori_route_tbl_pkg`` holds, per table set, one function per phase with a
``case`` on the router that assigns the row of entries indexed by destination, and one for the
phase labels indexed by port; ``default_entry`` and ``in_phase`` select by ``route_tbl_e``.
``RouteTblNone``, a router or destination beyond the set's router count and an out-of-range port
give the invalid entry ``{valid 0, port Local}`` and ``PhaseUp``.

Sensor-hub tables (``RouteTblHub``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Levels by router 0..7: 0, 1, 2, 1, 1, 2, 2, 3. Each cell is ``up/down``: the output port of the
entry for phase up and phase down (L Local, N North, E East, S South, W West, ``-`` invalid), as
written by ``ori_gen_tables`` (``make tables``).

======  =====  =====  =====  =====  =====  =====  =====  =====
router  d0     d1     d2     d3     d4     d5     d6     d7
======  =====  =====  =====  =====  =====  =====  =====  =====
0       -/-    E/E    E/E    W/W    -/-    S/S    S/S    S/S
1       -/-    L/L    E/E    W/-    -/-    W/-    W/-    W/-
2       -/-    W/-    L/L    E/-    -/-    E/-    E/-    E/-
3       -/-    E/-    W/W    L/L    -/-    E/-    E/-    E/-
4       -/-    W/-    W/-    W/-    -/-    E/E    N/N    N/N
5       -/-    W/-    W/-    W/-    -/-    L/L    W/-    N/N
6       -/-    S/-    S/-    S/-    -/-    S/-    L/L    E/E
7       -/-    S/-    S/-    S/-    -/-    S/-    W/-    L/L
======  =====  =====  =====  =====  =====  =====  =====  =====

Phase labels of the hub's input ports (``--``: port absent, ``PhaseUp`` in the package):

======  =====  =====  =====  =====  =====
router  L      N      E      S      W
======  =====  =====  =====  =====  =====
0       --     --     up     up     up
1       up     --     up     --     down
2       up     --     down   --     down
3       up     --     down   --     up
4       --     up     up     --     down
5       up     up     --     --     down
6       up     --     up     down   --
7       up     --     --     down   down
======  =====  =====  =====  =====  =====

Examples: router 1 to 3 goes West through router 0 (up, then down), since the hop 1 to 2 is
down and 2 to 3 up; router 2 to 5 has two four-hop paths (through 3 or 1) and takes East, the
lower port; router 5 to 6 goes through 4, since 7 to 6 would be a down-to-up turn.

Test-ring tables (``RouteTblRing6``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Levels by router 0..5: 0, 1, 2, 3, 2, 1.

======  =====  =====  =====  =====  =====  =====
router  d0     d1     d2     d3     d4     d5
======  =====  =====  =====  =====  =====  =====
0       L/L    E/E    E/E    E/E    W/W    W/W
1       W/-    L/L    E/E    E/E    W/-    W/-
2       W/-    W/-    L/L    E/E    W/-    W/-
3       E/-    W/-    W/-    L/L    E/-    E/-
4       E/-    E/-    E/-    W/W    L/L    E/-
5       E/-    E/-    E/-    W/W    W/W    L/L
======  =====  =====  =====  =====  =====  =====

Phase labels: Local up at every router; East down at routers 3, 4 and 5; West down at routers 1,
2 and 3; all other inputs up.

Self test
~~~~~~~~~

``ori_model_selftest`` (``make model``) checks the model, partly through the DPI functions,
against facts worked out by hand from the specification: router counts; neighbours and facing
ports of mesh, ring and bridge, and the symmetry of every link; XY and YX first hops (router 5
to 10 goes East under XY and North under YX); path lengths (7 routers corner to corner, budget
18); the hub's and ring's levels, phase labels, tie-breaks and invalid entries; that the default
tables of all four configurations pass the legality check; and that deliberately illegal tables
are rejected: a down-to-up turn, an invalid entry on a used path, a forwarding loop, a wrong phase
label, a ring that sends every packet East (dependency cycle), tables of the wrong size. Torus:
wraparound neighbours; first hops worked out by hand (0 to 3 West over the wrap, the ties 0 to 2
and 0 to 8 positive, 0 to 15 West under XY and South under YX); path lengths (corner to corner 3
routers, the farthest pairs 5, budget 14); sub-VC steps of injection, straight-on, turn and
ejection; ejection sub-VCs and datelines crossed of given pairs; and on tori of 3 to 6 by 3 to
5, XY and YX, that every path is minimal per dimension, crosses each dateline at most once and
carries the sub-VC the VC step gives hop by hop, that the dependency graph is acyclic with
datelines, and that without datelines a cycle is reported (from four routers per dimension up)
or, at 3x3, not. Result of ``make model`` when this section was written: 267 passed, 0
failed.

AXI network interfaces
----------------------

``ori_model_axi.h`` / ``ori_model_axi.cpp`` model the MI's address decode, the burst legality
rules and the packet sizes of the AXI network interface specification; ``ori_model_axi_dpi.cpp``
holds their DPI-C functions (imports in ``dv/common/ori_model_axi_dpi_pkg.sv``). A Verilator
build that imports them lists ``dv/model/ori_model_axi.cpp`` and
``dv/model/ori_model_axi_dpi.cpp`` as sources. Configuration indices are those above; index 3
(test ring) has no AXI interfaces and every function returns -1 for it.

**Address map.** 16 regions ``{base, limit, dest, enable}`` at 4 KiB granularity (AXI network
interface specification, "Address decode"): ``base`` and ``limit`` are page numbers (address
bits 12 and up, ``AddrW - 12`` bits), ``limit`` inclusive, and ``base > limit`` matches
nothing. Reset map of the edge fabric (indices 0 and 1): region ``i`` (0..7) maps pages
``[i * 0x10000, i * 0x10000 + 0xFFFF]`` (256 MiB at ``i * 256 MiB``) to router ``8 + i``,
regions 8..15 disabled, so ``0x8000_0000`` and above misses. Sensor hub (index 2): regions 0,
1 and 2 map pages ``0x00000 - 0x0FFFF``, ``0x10000 - 0x1FFFF`` and ``0x20000 - 0x2FFFF`` to
routers 6, 7 and 3, the rest disabled. Only the start address of a burst is decoded: the
lowest enabled region with ``base <= addr >> 12 <= limit`` wins (a legal burst never leaves
the page of its start address). Each index has one programmable map, at its reset values
until a test changes it, as the driver reprograms the node registers. The DPI functions take
and return byte ranges, as the driver's region functions do: ``ori_model_axi_set_region``
stores the pages of its byte ``base`` and ``limit`` (within the page width), and
``ori_model_axi_region`` gives the first byte (field 0, ``base * 4096``) and the last byte
(field 1, ``limit * 4096 + 4095``) of a region, and its page numbers as the node registers
hold them (fields 4 and 5).

**Legality** (AXI4; AXI4-Lite requests are single full-width INCR beats and always legal):
``AxLEN <= 15``; ``AxBURST`` is FIXED, INCR or WRAP (the reserved value 3 is illegal); a WRAP
burst has 2, 4, 8 or 16 beats and a start address aligned to the transfer size;
``2^AxSIZE <= StrbW``; an INCR burst from the size-aligned start address for
``(AxLEN + 1) * 2^AxSIZE`` bytes stays in the 4 KiB page of its start address.

**Expected outcome** (``ori_model_axi_expect``): an illegal burst is SLVERR whatever its address
(legality is checked first: the specification does not order the two checks, and the model
reads a malformed request as a protocol error); otherwise a decode miss is DECERR and a hit
gives the region's destination node.

**Packet sizes**: request ``ceil((1 + 4 + 8 + 3 + 2 + 1 + 4 + 3 + 4 + UserW + AddrW) / FlitW)``
flits (1 on the edge fabric, 2 on the hub); W ``1 + beats * DataW / FlitW`` plus
``ceil(beats * StrbW / FlitW)`` strobe flits when partial; B 1; R ``1 + beats * DataW / FlitW``.

.. code-block:: systemverilog

   import "DPI-C" function int ori_model_axi_reset_map(input int cfg);
   import "DPI-C" function int ori_model_axi_set_region(input int cfg, input int idx,
       input longint base, input longint limit, input int dest, input int enable);
   // field: 0 first byte, 1 last byte, 2 dest, 3 enable, 4 base page, 5 limit page
   import "DPI-C" function longint ori_model_axi_region(input int cfg, input int idx,
                                                        input int field);
   // index of the matching region, -2 on a miss
   import "DPI-C" function int ori_model_axi_match(input int cfg, input longint addr);
   // 1 legal, 0 illegal
   import "DPI-C" function int ori_model_axi_burst_legal(input int cfg, input longint addr,
       input int len, input int size, input int burst, input int lite);
   // destination node >= 0, -2 SLVERR (illegal burst), -3 DECERR (miss)
   import "DPI-C" function int ori_model_axi_expect(input int cfg, input longint addr,
       input int len, input int size, input int burst, input int lite);
   import "DPI-C" function int ori_model_axi_req_flits(input int cfg, input int is_aw);
   import "DPI-C" function int ori_model_axi_w_flits(input int cfg, input int beats,
                                                     input int partial);
   import "DPI-C" function int ori_model_axi_r_flits(input int cfg, input int beats);

Self test of the address decode (in ``ori_model_selftest``, ``make model``): the reset maps in
pages, the first byte of the first page and the last byte of the last page of a region, the
byte before the base and after the limit, the lowest index winning, a disabled region, a
single-page region, ``base > limit``, a 16-beat INCR that starts in the last page (in the
region), one that would cross into the next page (SLVERR) and one in the page after the limit
(DECERR), and the byte and page fields of the DPI functions. The rest of the AXI part has no
self test of its own; the MI tests exercise it against the design (``mi_pages_*`` the page
decode).

Counters and error capture
--------------------------

``ori_model_rel.h`` / ``ori_model_rel.cpp`` predict the performance counters and the error-log
captures; ``ori_model_rel_dpi.cpp`` holds their DPI-C functions (imports in
``dv/common/ori_model_rel_dpi_pkg.sv``; both files are in ``ORI_MODEL_DPI_SRCS``). Written from
the register specification (counter node), the reliability specification, the flit and link
specification ("Header", "SECDED code") and the router specification ("Errors"), never from
the RTL; routes come from the routing model above.

**Flit counts.** From a list of packets ``{source router, destination router, class, flits}``
on configuration 0, 1 or 2 (hub with its default tables): the source NI's ``NI_INJ_FLITS`` of
the class gets the flits; every router on the path, walked with the routing function from the
source's Local input, gets them on its output port (the destination router on Local); the
destination NI's ``NI_EJ_FLITS`` gets them. A packet that meets a route error (its own router,
a hub destination without endpoint) is injected and then leaves on no port and is never
ejected; the model counts it as a route error.

**Busy and stall bounds** over a window of counted cycles: a port that no packet uses has busy
and stall 0; otherwise ``flits <= busy <= window`` and ``stall <= busy``; with ``lone`` (packets
sent one at a time into an idle fabric, flits back to back) ``busy = flits`` and ``stall = 0``,
since a lone packet streams one flit per cycle and the credit loop is shorter than every
buffer. ``ori_model_cnt_check`` returns the first rule a measurement breaks.

**Error-log counters.** Every error and NI event counter of an error-log node is 16 bits and
saturates at ``0xFFFF`` (reliability specification, "Error log node"). The node's
counter-overflow flag (ERR_STATUS bit 2, write-1-to-clear) is set by the event that brings a
counter from below ``0xFFFF`` to ``0xFFFF``; later events of a saturated counter are not
counted and do not set it again, so a saturated counter raises the interrupt once. ERR_CLEAR
bit 1 zeroes the counters and keeps the flag; the events of the cycle of a counter clear count
from zero. A write-1-to-clear of the flag in the cycle of an event that sets it loses (the
event counts after the clear). ``err_cnt_step`` (C++)
and ``ori_model_err_cnt_step`` (DPI) take one cycle of one counter: its value and flag, the
events of the cycle (0, 1 or 2: the header and payload side of a port) and the two clears;
they return the new value, the flag and whether the cycle's events set it. The error-log
bench's node model (``dv/tb/rel``) takes every counter step from it.

**SECDED.** ``secded_column`` builds the parity-check matrix from the specification text; the
syndrome of an injected mask is the XOR of the columns of its bits (the flit was a codeword
before the flip); the decoder's outcome is none (0), corrected (a column) or uncorrectable.

**Error capture** of a flit ``{head, tail, poison, vc, dst, src}`` on link VC ``v`` hit by a
header and a payload mask, at the input that checks it (``ori_model_err_site``: the neighbour's
facing input for a router output port, the NI ejection port (log port 5) for Local, the
router's Local input for the NI injection port):

* header corrected: event 1 (counted, never captured), syndrome, VC ``v``, SrcID and DestID of
  the corrected header;
* header uncorrectable on a flit that opens a packet (the VC expects a head): event 2 with the
  fields as received (mask applied), the flit discarded, no payload event;
* header uncorrectable inside a packet: event 2 with the packet's fields (arrival registers),
  the flit rebuilt as a poisoned tail;
* payload corrected: event 3; uncorrectable: event 4 and poison set, unless the flit is already
  poisoned (also a rebuilt tail), then no event;
* masks of three or more bits are marked inexact (a SECDED code may miscorrect them; the model
  follows the decoder's columns and does not model a resulting VC mismatch).

.. code-block:: systemverilog

   import "DPI-C" function int ori_model_cnt_reset(input int cfg);
   import "DPI-C" function int ori_model_cnt_add(input int src, input int dst, input int cls,
                                                 input int flits);
   import "DPI-C" function int ori_model_cnt_port(input int router, input int port,
                                                  input int what);  // 0 flits, 1 packets
   import "DPI-C" function int ori_model_cnt_ni(input int router, input int dir, input int cls);
   import "DPI-C" function int ori_model_cnt_bound(input int router, input int port,
       input int window, input int lone, input int which);
   import "DPI-C" function int ori_model_cnt_check(input int router, input int port,
       input int window, input int lone, input int busy, input int flits, input int stall);
   import "DPI-C" function int ori_model_err_expect(input int cfg, input int head,
       input int tail, input int poison, input int vc, input int dst, input int src,
       input int link_vc, input int hdr_mask, input int pl0, input int pl1, input int pl2,
       input int pl3, input int in_packet);
   import "DPI-C" function int ori_model_err_field(input int field);
   import "DPI-C" function int ori_model_err_site(input int cfg, input int router,
                                                  input int port, input int which);
   import "DPI-C" function int ori_model_secded_syndrome(input int k, input int m0,
       input int m1, input int m2, input int m3);
   import "DPI-C" function int ori_model_secded_decode(input int k, input int syndrome);
   // [15:0] value, [16] flag after the cycle, [17] the cycle's events set the flag; -1 bad args
   import "DPI-C" function int ori_model_err_cnt_step(input int value, input int flag,
       input int inc, input int clear_cnt, input int clear_flag);

Self test ``ori_model_rel_selftest`` (``make model``): hand-worked routes and their counts
(edge XY and YX corner to corner, the hub's 1 to 3 through router 0 and 5 to 6 through 4,
route errors, bad arguments), the bounds and every rule of the check, the first matrix
columns worked out by hand, every single error corrected at its bit and every double error
uncorrectable for 11, 13, 32 and 64 data bits, every column equal to the NumPy matrix of
``secded_ref.py`` (``make model`` writes its columns to ``build/model/secded_cols.txt``; a
missing Python or NumPy fails the target), hand-worked capture cases (corrected, discarded,
rebuilt, poisoned, both codewords, the hub's weight-5 column) and the check sites of the edge
and hub links, and the error-counter step (one event, 0xFFFD + 1 below, 0xFFFE + 1 reaching
0xFFFF with the flag, the flag cleared with the value kept, an event at 0xFFFF setting no flag
and not wrapping, a set winning over the flag's clear in one cycle, a counter clear keeping the
flag, two events from 0xFFFD and from 0xFFFC, the events of a clear cycle counted). Result of ``make
model`` with these sections: 120 passed, 0 failed (routing and address-decode self test 169
passed, 0 failed).

Link layer with retry
---------------------

``ori_model_link.h`` / ``ori_model_link.cpp`` model one link with retry: the sender, the wire
and the receiver, cycle by cycle; ``ori_model_link_dpi.cpp`` holds their DPI-C functions
(imports in ``dv/common/ori_model_link_dpi_pkg.sv``; both files are in
``ORI_MODEL_DPI_SRCS``). Written from the link document (sections "Sequence space", "Link
words", "Receiver", "Sender", "Lost NACK, without a timeout", "Cumulative credits", "Replay
depth", "Link failure", "Module ports") and the flit document ("SECDED code"), never from the
RTL; the SECDED columns are those of the error-capture model above.

**Why cycle by cycle.** The link document fixes every register of the pair and every decision
in the cycle it is taken (link register priority, the cycle a NACK takes effect, when returned
credits become usable, the grant condition with its lookahead, the cycle of each event). So
the model predicts exact values, not bounds: from the inputs of the pair alone (grants,
offered flits, the receiver buffer's credits that fall due, and the bit flips on the wire and
at the injection inputs, per cycle) it gives, in every cycle, the sender's ``credit_avail_o``,
its link register (control codeword and the identity of the flit, with the flip applied at the
register input), ``enter_valid_o``, both fire outputs, the sender's event and ``perf_o``, the
receiver's ``acc_o`` and event and its backward register. Retries, replayed flits and events
are totals of these.

**State.** Sender: replay buffer of 4 entries (flit identity, VC, header data), pointers
``ack``, ``snd``, ``wr`` modulo 8, ``sgen``, per VC the last good cumulative count and the
credit counter (reset to the receiver's depth), ``rcnt``, ``bcnt``, the failed flag, and the
send high-water mark (the next sequence number never sent), which decides whether a flit
leaving the buffer is sent again (``perf_o.replay``) or sent for the first time after a replay
(a backlog flit). Receiver: ``exp``, ``drop``, ``rgen``, per VC the cumulative count, the
backward register.

**Cycle.** ``eval(masks)`` takes the wire flips of the cycle (forward control codeword, flit
header and payload codewords, backward codeword) and computes the outputs: the receiver's
classification in the document's order (control check with the more-than-one-valid rule;
current unless ``drop`` and ``gen != rgen``; in sequence; header uncorrectable or its
corrected VC field not the valid's VC; payload uncorrectable), its action and event, and the
sender's decode of the backward word (bad: nonzero syndrome or a sequence number it never
wrote; good: credits, acknowledgement, progress, a NACK of a new generation). ``commit(inputs)``
is the end of the cycle: grant and offer, the link register load by the document's priority
(pending replay or backlog, else the new flit, else an idle word with ``seq = snd``), both
computed from the cycle's state, then the NACK's ``snd <= seq``, ``sgen <= gen``, the credit
counter ``- consume + inc``, ``ack <= seq``, and the receiver's update and backward register
with ``cum + leave + disc``. The flit flip ``flit_flip_i`` and ``link_inj_i.fwd_mask`` (only on
a word carrying a flit) are applied at the register input; ``link_inj_i.bwd_mask`` at the
backward register input. ``commit`` refuses inputs that break the pair's rules (a grant
without ``credit_avail``, a non-one-hot grant or offer, an offer into a full buffer).

**The failure event.** A bad backward word that makes ``bcnt`` reach the limit reports
``LinkErrFail`` and no ``LinkErrBwd`` in that cycle (link document, "Link failure": one event
per cycle). When this section was first written the document left that open and the model had
chosen so; the document now says it.

**Range check of a backward word.** As the document says: a word whose ``seq - ack`` exceeds
``hi - ack`` (a number not yet sent) is bad.

**Errors that enter the link** (link document, section of that name). A flit offered to the
sender may carry damage, given as flips of its clean header and payload codewords
(``LinkFlit.pre``; DPI ``ori_model_link_set_pre`` before the commit that offers it): the
injection site before the replay buffer, or an upset upstream. The replay buffer holds the
flit with its damage, so every sending carries it; the sender's detector gives the marks
``pre_hdr`` and ``pre_pl`` (the damaged codeword's syndrome, which is that of its flips, is
uncorrectable) in the same commit, they are kept in the entry and sent in bits 7 and 8 of the
forward control codeword (data width 9, 5 check bits, 14 bits). The receiver adds to the
control check a mark on an idle word, and classifies a current in-sequence flit on the sum of
the damage, the link-register flip and the wire flips as the document's cases 4a to 4f
(``LinkCls``, output field ``LmCls``): 4a and 4c NACK as before; 4b (header uncorrectable,
``pre_hdr``), 4e (payload uncorrectable, ``pre_pl``) and 4f are accepted without an event; 4d
(payload uncorrectable, not marked, poison set in the corrected header: bit ``2 * IdW + 2`` of
the header data) is accepted with ``LinkErrPl`` and no NACK. Totals: flits accepted per class
(``LsAccHdrPre``, ``LsAccPlPre``, ``LsAccPlPoison``) and marked words sent (``LsMarkedSent``).
The top-level error scoreboard asks the same pair for an injection before the replay buffer
(``ori_top_link_pred`` kinds ``KindPreHdr``, ``KindPrePl``): no link event, retry or replayed
flit, and one flit accepted as 4b or 4e for a two-bit flip.

**Not modelled.** Masks that the code does not guarantee to detect (four or more bits in one
codeword; three or more in a flit codeword, which SECDED may miscorrect): the model follows the
decoder's columns, and a valid without a flit that passes the control check is reported as a
rule error. The router and NI around the pair (arrival state machine, buffers) are the bench's.

.. code-block:: systemverilog

   import "DPI-C" function int ori_model_link_new(input int cfg, input int depth,
       input int cred_w, input int lookahead);   // handle, -1 bad arguments
   import "DPI-C" function int ori_model_link_reset(input int h);
   import "DPI-C" function int ori_model_link_eval(input int h, input int fwd_mask,
       input int hdr_mask, input int pl0, input int pl1, input int pl2, input int bwd_mask);
   import "DPI-C" function int ori_model_link_out(input int h, input int field);
   // {bwd_fire, fwd_fire, enter_valid[2:0]}; -2 when the inputs broke a rule
   import "DPI-C" function int ori_model_link_commit(input int h, input int consume,
       input int nxt_valid, input int nxt_id, input int nxt_hdr, input int flip_hdr,
       input int flip_pl0, input int flip_pl1, input int flip_pl2, input int fwd_arm,
       input int fwd_mask, input int bwd_arm, input int bwd_mask, input int leave,
       input int disc);
   // damage of the flit offered in the next commit (header, payload words 0 .. 2)
   import "DPI-C" function int ori_model_link_set_pre(input int h, input int hdr,
       input int pl0, input int pl1, input int pl2);
   import "DPI-C" function string ori_model_link_error(input int h);
   import "DPI-C" function int ori_model_link_stat(input int h, input int which);

Output fields and totals are named in ``ori_model_link_dpi_pkg`` (``Lm*``, ``Ls*``).

Self test ``ori_model_link_selftest`` (``make model``), against cycles traced by hand from the
link document on a lone VC with a grant whenever allowed and a buffer that lets each flit
leave in the next cycle: codeword widths (12 and 20 bits on both configurations) and
encodings from the SECDED columns (the forward columns 7, 11, 13, 14, 19, 21, 22; the nack bit's
backward column 38); the error-free stream (first flit on the link in cycle 2 with lookahead
2 and in cycle 1 with lookahead 1, one flit per cycle, at most two replay entries occupied,
also on the hub's depth of 4); an uncorrectable payload on flit 3 (``LinkErrPl`` in cycle 5,
retry in 6, flits 3, 4, 5 replayed in 8 to 10, flit 6 in 11, flit 7 in 13); the same with the
first NACK word hit (``LinkErrBwd`` in 6, retry in 7, replays in 9 to 12); a control error on
an idle word (``LinkErrCtrl`` in 3, retry in 4 with nothing to replay, drop in cycles 3 to 5);
a lost replayed flit (``LinkErrCtrl`` in 5 and 8, ``LinkErrSeq`` in 9, retries in 6 and 10);
eight bad backward words in cycles 10 to 17 (``LinkErrFail`` in 17, failed from 18, 15
``LinkErrBwd``); every flit corrupted until cycle 120 (one ``LinkErrFail``, at least 8
retries, then every flit delivered in order); 200 flits on three VCs with a flipped backward
word every third cycle (every credit back). Result when this section was written: 58 passed,
0 failed. Errors that enter the link, added since (the codeword widths are now 14 and 20 bits,
the marks' forward columns 25 and 26): flit 3 offered with a two-bit header or payload damage
(marked in its word in cycle 5 only, accepted as 4b or 4e, no event, retry or replay, flit 19
in cycle 21), also on the hub with lookahead 1; a poisoned flit damaged upstream (4e) and one
hit on the link (4d: ``LinkErrPl`` in 5, no NACK); a payload-marked flit whose header is hit
on the link (``LinkErrHdr`` in 5, retry in 6, replays in 8 to 10, the mark sent again in 8,
accepted as 4e) and a header-marked flit whose payload is hit (4b, no event); a one-bit damage
(never marked) plus a one-bit link flip in the same codeword (``LinkErrPl``, retry, the replay
accepted); a header-marked flit 4 behind a link error on flit 3 (marked words in cycles 6 and
9, accepted as 4b on its replay); every flit damaged (60 accepted as 4e, never failed); a mark
on an idle word (``LinkErrCtrl`` in 3, retry in 4). ``make model`` ran: 104 passed, 0 failed.
A copy of the model without the detector's header mark (a deliberate test bug, not in the
repository) failed 11 of them.
