Integration guide
=================

Top level
---------

``ori_noc`` (``rtl/top``) is the fabric. The configuration wrappers ``ori_noc_edge`` and
``ori_noc_hub`` instantiate it with a shipped configuration and the configuration's types, and
are the modules an SoC instantiates. The types of each shipped configuration are in a package:
``ori_edge_types_pkg`` and ``ori_hub_types_pkg`` (``rtl/top``), each declaring with the typedef
macros ``hdr_t``, ``flit_t``, ``link_fwd_t``, ``link_bwd_t``, ``ni_flit_t``, the AXI bundles
``axi_aw_chan_t`` ... ``axi_req_t``, ``axi_rsp_t`` and the APB bundles ``apb_req_t``,
``apb_rsp_t``.

.. code-block:: systemverilog

   module ori_noc #(
     parameter ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
     parameter type           hdr_t      = logic,
     parameter type           flit_t     = logic,
     parameter type           link_fwd_t = logic,
     parameter type           link_bwd_t = logic,
     parameter type           ni_flit_t  = logic,
     parameter type           axi_req_t  = logic,
     parameter type           axi_rsp_t  = logic,
     parameter type           apb_req_t  = logic,
     parameter type           apb_rsp_t  = logic
   ) (
     // NoC clock and reset
     input  logic                 clk_noc_i,
     input  logic                 rst_noc_ni,
     // Configuration clock, reset and APB4 subordinate port
     input  logic                 clk_cfg_i,
     input  logic                 rst_cfg_ni,
     input  apb_req_t             apb_req_i,
     output apb_rsp_t             apb_rsp_o,
     // Endpoint clocks and resets, indexed by endpoint (ascending router order)
     input  logic     [NumEp-1:0] clk_ep_i,
     input  logic     [NumEp-1:0] rst_ep_ni,
     // Manager interfaces: AXI4 subordinate ports, indexed by MI (ascending router order)
     input  axi_req_t [NumMi-1:0] mi_req_i,
     output axi_rsp_t [NumMi-1:0] mi_rsp_o,
     // Subordinate interfaces: AXI4 manager ports, indexed by SI (ascending router order)
     output axi_req_t [NumSi-1:0] si_req_o,
     input  axi_rsp_t [NumSi-1:0] si_rsp_i,
     // Quiesce request and acknowledge per endpoint, four-phase
     input  logic     [NumEp-1:0] qreq_i,
     output logic     [NumEp-1:0] qack_o,
     // Level interrupts (NoC clock domain, register outputs)
     output logic                 irq_error_o,
     output logic                 irq_timeout_o,
     // Test
     input  logic                 scan_mode_i,
     input  logic                 scan_en_i
   );

This port list is final for the first release. ``ori_noc_edge`` and ``ori_noc_hub`` have the
same ports with the configuration's types.

``NumEp``, ``NumMi``, ``NumSi`` are ``ori_pkg::num_ep``, ``num_mi``, ``num_si`` of ``Cfg``. MI
``m`` is the ``m``-th router (ascending) whose endpoint is an MI, and its clock is
``clk_ep_i[e]`` where ``e`` is that router's endpoint index; likewise for SIs. An AXI4-Lite
interface uses the same bundles; the fields AXI4-Lite lacks are ignored on input and driven to
zero (or the full-width, single-beat values) on output.

Clock domain of every port:

======================================  ==============  ====================================
port                                    domain          notes
======================================  ==============  ====================================
``clk_noc_i``, ``rst_noc_ni``           NoC             reset asynchronous, synchronized
                                                        inside
``clk_cfg_i``, ``rst_cfg_ni``,          configuration   APB4, zero wait states at the block;
``apb_req_i``, ``apb_rsp_o``                            the crossing adds NoC cycles
``clk_ep_i[e]``, ``rst_ep_ni[e]``       endpoint ``e``  reset asynchronous, synchronized
                                                        into both sides of its crossing
``mi_req_i[m]``, ``mi_rsp_o[m]``        endpoint of     AXI4 (or AXI4-Lite) valid/ready
                                        MI ``m``
``si_req_o[s]``, ``si_rsp_i[s]``        endpoint of     AXI4 (or AXI4-Lite) valid/ready
                                        SI ``s``
``qreq_i[e]``, ``qack_o[e]``            endpoint ``e``  four-phase: raise qreq, wait for
                                                        qack, reset the endpoint if needed,
                                                        drop qreq, wait for qack low
``irq_error_o``, ``irq_timeout_o``      NoC             level, from flops; synchronize them
                                                        into the interrupt controller's
                                                        clock
``scan_mode_i``, ``scan_en_i``          static / scan   0 in functional mode
======================================  ==============  ====================================

Inside, ``ori_noc`` is built from four partition modules ("Partitions and straps" below):
the register unit ``ori_noc_cfg`` (the APB crossing ``ori_apb_cdc`` and ``ori_cfg``: register
block, status-chain master, timeout timebase, interrupts); per router position one
``ori_noc_router_node`` (``ori_router`` with its own clock gate and its status node
``ori_noc_node``: the chain stop, the error-log node at offsets 0x000 - 0x3FF, passing 0x000 -
0x1FF on to the position's MI, the counter node at 0x800 - 0xBFF and, with the link layer, the
link-layer log at 0xC00 - 0xFFF; the router itself answers 0x400 - 0x7FF), joined to its
neighbours; per endpoint the crossing ``ori_axi_cdc`` (endpoint clock to NoC clock, resets of
both sides and the quiesce handshake as the clock-crossing document says) and the NI
``ori_noc_ni`` (``ori_ni_mi`` or ``ori_ni_si`` with ``Lite`` from ``Cfg.ep``,
``ori_ni_flit_port``, and the NI clock gate ``ori_ni_gate`` in front of both). The error-log
nodes' summary chain ends at ``ori_cfg``.

Clock gating
~~~~~~~~~~~~

Every router and every network interface (the NI with its flit port) runs on a clock of its
own behind one ``ori_tech_clkgate``. A gate is on while anything arrives for its unit (a flit
or credit on a link, with the link layer a changed link word, an AXI valid from the crossing, a
node register access, an armed error or link injection, a quiesce or fence change), while the
unit holds state, and for a few cycles after
the last of these; it is always on while ``CTRL.clkgate_en`` is 0 and whenever ``scan_mode_i``
or ``scan_en_i`` is 1 (the gate's test enable). Every term of a gate enable is a short path
from registers: the arrivals are flop outputs of the link, the crossing, the status node and
the error log (with the link layer also the link sender's and receiver's ``wake_o``: a compare
of the link wires with local registers, link document, "Module ports"), the quiesce request and
acknowledge are synchronizer and acknowledge registers,
and the hold-on is a count register of the gate. The unit's own idle or busy terms, which are
deep in the NI or the router, only load that count (its D input, a full cycle): a unit leaves
idle only through an arrival, which loads the count, so the count is nonzero whenever the unit
holds state (assertion ``BusyCovered`` in ``ori_ni_gate`` and ``ori_router``) and the gate
opens and closes in the same cycles as with the idle terms in the enable. The arrivals open
the gate for the very edge that captures the first arriving flit: a wake-up costs no cycle. The clock crossings, the register unit and the status nodes run on the
ungated NoC clock; each router's ``GATED_CYCLES`` counter counts the cycles its gate
suppressed. The implementation flow replaces ``ori_tech_clkgate`` by the platform's
integrated clock-gate cell; clock-tree synthesis balances the gated clocks with the ungated
one, so that the flops on either side of a gate see one clock edge.

Scan
~~~~

``scan_mode_i`` (held 1 for the whole scan test) makes every reset synchronizer pass its pin
reset (``ori_rst_sync``) and turns every clock gate on; ``scan_en_i`` (1 while shifting) turns
every clock gate on as well. Synchronizer flops are ordinary flops, reset by the reset
synchronizer of their own domain, which passes the pin reset in scan mode. No scan chain is
inserted by this repository (the implementation flow's step).

Clocks and resets
-----------------

* ``clk_noc_i`` 500 MHz, ``clk_ep_i[e]`` 400 MHz each (asynchronous to each other and to the
  NoC clock), ``clk_cfg_i`` 100 MHz.
* Resets are active low and asynchronous; each is synchronized in every domain that uses it
  (``ori_rst_sync``). An endpoint reset resets both sides of that endpoint's clock crossing; the
  rest of the fabric keeps running. ``scan_mode_i`` makes every reset synchronizer pass its pin
  reset.

Integration requirements
------------------------

* ``SI_TIMEOUT_LIMIT`` must be below ``TIMEOUT_LIMIT`` (reset values 512 and 1024 ticks of
  ``TIMEOUT_PRESCALE + 1`` NoC cycles, 64 at reset), so that an SI answers a hung subordinate's
  transaction before its MI times it out; the MI's argument against epoch aliasing relies on it
  (AXI network interface document, "Response identification").
* ``SI_TIMEOUT_LIMIT`` must exceed the slowest subordinate's response time plus the SI's own
  queueing (16 writes of 16 beats is about 256 cycles), or a busy subordinate is fenced as hung;
  ``TIMEOUT_LIMIT`` must exceed that plus the network round trip. With ``SI_TIMEOUT_LIMIT = 0``
  an SI never drains a W packet whose AW was lost when no later AW of its source proves the
  loss (subordinate interface document).
* A manager may make RREADY and BREADY depend on anything: the MI's B and R buffers are
  separate and every request reserves its response, so no choice of the manager holds VC0 in
  the network; a manager that never takes its responses only keeps its own interface (and its
  quiesce) from completing.
* Reset an endpoint only while its quiesce is acknowledged (``qreq_i`` high, ``qack_o`` high,
  or the QUIESCE_REQ bit and QUIESCE_ACK): the crossing's FIFOs are then empty, and the reset of
  both their sides loses nothing. Keep the four-phase order: raise a new request only after
  ``qack_o`` has fallen. After resetting a fenced subordinate, clear its SI's fence (NI_CTRL)
  only then, never before.
* AXI5 poison and data check (AXI network interface document, "AXI5 poison and data check"):
  on the edge fabric every AXI4 interface has the extensions, so every manager at an MI must
  drive WDATACHK, AWADDRCHK and ARADDRCHK (odd parity per byte) and WPOISON, and every
  subordinate at an AXI4 SI RDATACHK and RPOISON. A component without them needs a parity
  generator at its boundary (``ori_byte_parity_gen``, common cells document) and WPOISON or
  RPOISON tied to 0: with the check bits tied instead, every beat whose byte has even parity
  travels poisoned and every request is answered SLVERR. RPOISON, RDATACHK, WPOISON, WDATACHK
  and AxADDRCHK driven by the fabric should be checked by the component that takes them. On
  the sensor hub and at the AXI4-Lite interfaces the fields are ignored on input and driven 0.

Bring-up
--------

1. Release ``rst_noc_ni``, ``rst_cfg_ni`` and the endpoint resets (any order).
2. Read ``ID`` and the configuration registers over APB.
3. Program the MI address regions through the status chain (node = the MI's router,
   offsets ``0x000 + 16 * i``), unless the reset defaults of the configuration fit.
4. On ring and hybrid fabrics, load and read back the up-down tables through the chain (node =
   router, offset ``0x400 + 4 * (2 * dst + phase)``), checking the parity-error bit.
5. Start traffic.

``sw/`` holds the register header generated from the SystemRDL source and a small driver that
does steps 2 to 4 over a two-function register-access layer.

Driver
------

The C driver in ``sw/`` brings the fabric up (steps 2 to 4 of "Bring-up") and services it at
run time (interrupts, error logs, error injection, counters, quiesce, timeouts; the driver
document has the whole API); the top-level testbench runs the same code over DPI-C. Plain C11 (``gcc -std=c11 -Wall -Wextra -Werror
-O2``), no dynamic allocation, and every wait on the hardware is a poll loop with a bound.

======================================  ======================================================
file                                    content
======================================  ======================================================
``sw/ori_regs.h``                       generated register header (``make regs``); the driver
                                        takes every global register offset and field from it
``sw/ori_noc_drv.h``                    API, HAL, node register encodings, error codes
``sw/ori_noc_drv.c``                    init, status-chain access, MI regions, table load/verify
``sw/ori_noc_topo.c``                   topology from the configuration registers, up-down tables
``sw/ori_noc_rel.c``                    interrupt service, error logs, injection, counters,
                                        quiesce, timeouts
``sw/dpi/ori_noc_drv_dpi.c``            DPI-C bridge for the SystemVerilog testbench
``sw/test/ori_noc_drv_selftest.c``      host self test against a fake register file
``sw/test/ori_noc_drv_model_check.c``   computed tables against the C++ reference model
``sw/test/ori_noc_rel_selftest.c``      host self test of the run-time functions
``sw/test/ori_fake_regs.[ch]``          register-level fake of the HAL (node window, nodes)
``sw/sw.mk``                            ``make sw``: library, bridge compile, the tests
``dv/common/ori_drv_dpi_pkg.sv``        DPI-C imports and the stepped-way task (``ori_drv_run``)
``dv/common/ori_drv_apb_port.svh``      APB port class of the stepped way
======================================  ======================================================

HAL
~~~

The platform supplies two functions; ``offset`` is the byte offset in the global register
block (``ID`` at 0), ``ctx`` the pointer given to ``ori_noc_init``:

.. code-block:: c

   uint32_t ori_hal_read32(void *ctx, uint32_t offset);
   void     ori_hal_write32(void *ctx, uint32_t offset, uint32_t value);

The HAL reports no bus errors; the driver does not address unmapped registers.

Context and API
~~~~~~~~~~~~~~~

``ori_noc_t`` (caller storage) holds the HAL context, ``ID``, ``VERSION``, the fabric
description read from ``CFG_TOPO``, ``CFG_WIDTH`` and ``CFG_EP`` (``ori_noc_fabric_t``:
topology, routing, routers, mesh x and y, ring size, widths, VC depth, endpoint counts), the
poll bound ``poll_limit`` (``ORI_NOC_POLL_LIMIT`` = 1000 ``CHAIN_STATUS`` reads unless
changed) and the diagnostics of the last failure (node, offset, status, read value). Every
function returns 0 or a negative error code.

====================================  ============================================================
function                              effect
====================================  ============================================================
``ori_noc_init``                      checks ``ID`` ("ORIN") and ``VERSION`` major 1, reads the
                                      configuration registers and checks they describe a legal
                                      fabric (router count equal to the topology's, up-down
                                      exactly on ring and hybrid, MIs + SIs = endpoints); clears
                                      a stale ``CHAIN_STATUS.overrun``
``ori_noc_node_read`` / ``_write``    one status-chain access (below)
``ori_noc_set_region``                MI region ``{base, limit, dest, enable}``: writes
                                      ``{enable 0, dest}`` first, then base, limit and
                                      ``{enable, dest}``, then reads all three back
``ori_noc_get_region``                reads one region back
``ori_noc_updown_compute``            up-down tables from the fabric description and an endpoint
                                      table (below); ``ORI_NOC_ENOTABLE`` on a mesh
``ori_noc_updown_load``               writes every entry ``(dst, phase)`` of every router
``ori_noc_updown_verify``             reads every entry back: entry bits equal, parity-error bit
                                      clear
``ori_noc_route_entry_write``         one entry, optionally with inverted parity (error injection)
``ori_noc_route_entry_read``          one entry, raw (entry, stored parity, parity-error bit)
``ori_noc_check_endpoints``           endpoint table against ``CFG_EP``'s MI and SI counts
``ori_noc_bringup``                   init, endpoint check, and on up-down fabrics compute, load
                                      and verify; regions stay at their reset values unless
                                      ``ori_noc_set_region`` is called
``ori_noc_strerror``                  text of an error code
====================================  ============================================================

The endpoint table (``ori_pkg::ep_e`` per router) is not in the configuration registers; the
functions that need it take it as an argument (``uint8_t ep_kind[]``, one entry per router).
Tables may also be given as data: fill ``ori_noc_updown_t.entry[router][dst][phase]`` with
``{valid[3], port[2:0]}`` and call load and verify.

Status-chain access
~~~~~~~~~~~~~~~~~~~

1. Poll ``CHAIN_STATUS`` until ``busy`` is low (``ORI_NOC_EBUSY`` after ``poll_limit``
   reads); a set ``overrun`` here belongs to an earlier access and is cleared through
   ``CHAIN_CLEAR`` and counted (``stale_overruns``).
2. Write ``CHAIN_ADDR`` ``{node, offset}``, for a write ``CHAIN_WDATA``, then ``CHAIN_CMD``
   with ``go`` (and ``write``).
3. Poll ``CHAIN_STATUS`` until ``busy`` is low and ``done`` high (``ORI_NOC_ETIMEOUT`` after
   ``poll_limit`` reads). ``overrun`` set: cleared, ``ORI_NOC_EOVERRUN``. ``err`` set:
   ``ORI_NOC_ECHAIN``. A read then takes ``CHAIN_RDATA``.

Ordering this relies on: the register block applies ``go`` one cycle after the APB access
phase and raises ``busy`` one cycle later, while the next APB transfer first crosses the
APB clock crossing; so the first status read after the ``CHAIN_CMD`` write never sees the
``done`` of the previous access. A bus without that crossing, with back-to-back transfers in
the NoC clock, would break this; none is shipped.

Error codes
~~~~~~~~~~~

==========================  =====  ===========================================================
code                        value  meaning
==========================  =====  ===========================================================
``ORI_NOC_OK``              0      success
``ORI_NOC_EINVAL``          -1     argument out of range (node, offset, region, destination,
                                   endpoint kind, table size) or a null pointer
``ORI_NOC_EID``             -2     ``ID`` is not 0x4F52494E
``ORI_NOC_EVERSION``        -3     ``VERSION`` major is not 1
``ORI_NOC_ECONFIG``         -4     configuration registers inconsistent, or an endpoint table
                                   that disagrees with ``CFG_EP``
``ORI_NOC_EBUSY``           -5     ``busy`` did not fall before an access
``ORI_NOC_ETIMEOUT``        -6     an access did not complete within ``poll_limit`` reads
``ORI_NOC_ECHAIN``          -7     ``CHAIN_STATUS.err``: the node answered ``err`` (unmapped
                                   offset, absent node, illegal write) or the chain master
                                   timed out
``ORI_NOC_EOVERRUN``        -8     ``overrun`` was set during the access (cleared)
``ORI_NOC_EVERIFY``         -9     read-back differs from what was written
``ORI_NOC_EPARITY``         -10    a route-table entry reads back with its parity-error bit
``ORI_NOC_ENOTABLE``        -11    table operation on a dimension-order fabric
``ORI_NOC_ESTATE``          -12    context not initialized (or, over DPI, no tables computed
                                   yet, or a stepped command still running)
==========================  =====  ===========================================================

Up-down tables
~~~~~~~~~~~~~~

``ori_noc_updown_compute`` follows the model specification, "Up-down tables", written again
from that text: topology as in "Model internals" (mesh routers from ``ring_size``, ring East
``i + 1`` and West ``i - 1``, bridge 0.South to the first mesh router's West), breadth-first
levels from router 0, a hop up when it goes to a lower level or to the lower index at the same
level, input-port phase labels from the orientation of the arriving link (Local and absent
ports up), per destination with an endpoint the fewest legal hops ``dist[router][phase]`` by
relaxation until no change, then per entry Local at the destination or the lowest port whose
hop is allowed and one hop closer; no legal path, or a destination without endpoint, gives
the invalid entry ``{valid 0, port Local}``. The phase labels are fixed in the routers (the
generated table package); the driver computes them only to check them against the model.

DPI-C bridge
~~~~~~~~~~~~

``sw/dpi/ori_noc_drv_dpi.c`` holds one driver context for the simulation and offers two ways to  
the registers, both in ``ori_drv_dpi_pkg``:

* Direct: ``import "DPI-C" context task`` ``ori_drv_init``, ``ori_drv_run_bringup``,
  ``ori_drv_node_read``, ``ori_drv_node_write``, ``ori_drv_set_region``,
  ``ori_drv_get_region``, ``ori_drv_updown_verify``, ``ori_drv_inject_route_parity``, each
  with an ``output int result``. The HAL calls the tasks that the testbench exports:
  ``export "DPI-C" task ori_tb_apb_read`` (``input int addr, output int data``) and
  ``ori_tb_apb_write`` (``input int addr, input int data``), ``addr`` the byte offset.
  Verilator (5.052) refuses timing controls inside an exported task, so in Verilator these
  exports must complete in zero time (a register model or a back door), and C reaches them
  only from an imported ``context`` task. When the calling scope does not hold the exports,
  ``ori_drv_set_scope($sformatf("%m"))`` from the exporting module names it.
* Stepped, for an APB agent that takes time: ``ori_drv_run(port, cmd, args, outs, result)``
  starts the command on a driver thread (POSIX threads) and performs each transfer the driver
  asks for through ``port``, an object of a class that extends ``ori_drv_apb_port`` (tasks
  ``read`` and ``write``, implemented by the testbench's APB agent). The driver thread and the
  simulation alternate strictly under one mutex, and the driver thread never calls the
  simulator.
* Without register access: ``ori_drv_set_endpoint(router, kind)`` (the endpoint table used by
  the next bring-up), ``ori_drv_table_entry(router, dst, phase)`` (tables of the last
  bring-up, -1 when none), ``ori_drv_fabric(field)``, ``ori_drv_strerror(err)``.

A Verilator build lists ``sw/dpi/ori_noc_drv_dpi.c``, ``sw/ori_noc_drv.c`` and
``sw/ori_noc_topo.c`` as sources (``ORI_SW_DPI_SRCS`` in ``sw/sw.mk``) with  
``-CFLAGS -I<repository>/sw``; Verilator compiles them as C++, and ``make sw`` compiles the
bridge both as C11 and as C++.

What was run
~~~~~~~~~~~~

``make sw``: the self test (fake register file of the global registers and of a chain that
keeps MI regions and route tables with parity; chain protocol use, errors, poll bounds,
regions, the computed hub and test-ring tables against the tables printed in the model
specification, parity injection) gave 205 passed, 0 failed; the comparison with the C++
reference model (every entry and phase label of configurations 0 to 3) gave 280 passed, 0
failed. The DPI bridge was compiled and run under Verilator 5.052 with a small bench whose
exported tasks model the sensor hub's registers (both ways, bring-up, regions, parity
injection); that bench is not in the test suite. The driver has not yet run against the RTL
of ``ori_noc``: the top-level testbench does not exist yet.

Top-level microarchitecture
---------------------------

This section describes the implementation of ``ori_noc``, the wrappers and the type packages
(``rtl/top``). The port list above is the specification; where it leaves a choice, the choice
made is stated here.

Block diagram
~~~~~~~~~~~~~

.. code-block:: text

   apb_req_i/apb_rsp_o (clk_cfg)
     -> ori_noc_cfg: ori_apb_cdc -> ori_cfg (clk_noc) --chain[0]--> node 0 -> ... -> node N-1
                                      ^                                               |
                                      '------------------- chain[N] -----------------'
   node r (ori_noc_router_node, strap_i = ori_strap_pkg::router_strap(Cfg, r)):
           ori_noc_node stop r: router port -> ori_router node_req_i / node_rsp_o
                                NI port     -> error-log node -> MI of router r (if any)
           ori_router links <-> neighbours' facing ports (ori_pkg::neighbor, neighbor_port)

   endpoint e at router r = ori_pkg::ep_router(Cfg, e):
   MI:  mi_req_i[m] (clk_ep_i[e]) -> ori_axi_cdc (EpIsManager 1) -> ori_noc_ni (Kind, node_i r)
   SI:  si_req_o[s] (clk_ep_i[e]) <- ori_axi_cdc (EpIsManager 0) <- ori_noc_ni (Kind, node_i r)
        ori_noc_ni: ori_ni_mi / ori_ni_si -> ori_ni_flit_port -> Local port of node r

``m`` (``s``) is the number of MIs (SIs) at routers below ``r``; ``Lite`` is set for
``EpMiAxiLite`` and ``EpSiAxiLite``. Every instance is connected by name; ``ori_noc`` has no
logic of its own beyond the NoC reset synchronizer and wiring. The network of router nodes is
built in ``ori_noc`` itself: ``ori_network`` is the network of routers alone, without status
nodes, which the network bench and the NI agent's fabric use (network document).

Types
~~~~~

``ori_edge_types_pkg`` and ``ori_hub_types_pkg`` declare the flit and link types with
``ORI_TYPEDEF_NOC`` (prefix ``edge`` or ``hub``, aliased to ``hdr_t`` ... ``ni_flit_t``), the AXI
bundles with ``ORI_TYPEDEF_AXI`` (prefix ``axi``) from the configuration's AXI widths, and the
APB4 bundles with ``ORI_TYPEDEF_APB`` (prefix ``apb``, 32-bit address and data). ``EdgeYxCfg``
differs from ``EdgeCfg`` only in its routing, so ``ori_noc_edge`` uses the edge package for both
values of ``RouteYx`` and checks at elaboration that the widths agree.

The parameter list of ``ori_noc`` carries the request and response bundles but not the five
channel types that ``ori_axi_cdc`` stores in its FIFOs. ``ori_noc`` declares them itself with
``ORI_TYPEDEF_AXI`` from ``Cfg`` and checks at elaboration that ``$bits`` of ``axi_req_t`` and
``axi_rsp_t`` equal those of its own bundles; the units check the flit and link types. The
APB bundles are checked against 32-bit address and data.

Partitions and straps
~~~~~~~~~~~~~~~~~~~~~

The partitions that synthesis and layout see are modules of the RTL (architecture, "Physical
design"); ``ori_noc`` holds nothing else but the NoC reset synchronizer and wires, on both
configurations:

=========================  ==========================================================  ==============
module                     contents; boundary                                          clocks
=========================  ==========================================================  ==============
``ori_noc_router_node``    ``ori_router`` and ``ori_noc_node`` (chain stop, error-log  NoC
                           node, counter node, link-layer log where the configuration
                           has the link layer). Links out and input credits are the
                           router's link registers; chain and summary words leave
                           from the node's registers; every event, counter and
                           NI-side input is registered on entry by the node.
``ori_noc_ni``             ``ori_ni_mi`` or ``ori_ni_si``, ``ori_ni_flit_port``, the   NoC (gated)
                           NI clock gate, the timeout timebase registers. The flit
                           port's link register and credit register face the
                           router; the crossing's FIFOs face the AXI side.
``ori_axi_cdc``            the five clock-crossing FIFOs and reset synchronizers (as   endpoint, NoC
                           before); FIFOs on both sides.
``ori_noc_cfg``            ``ori_apb_cdc``, ``ori_cfg`` and the configuration          configuration,
                           domain's reset synchronizer; every output toward the        NoC
                           fabric is a register of ``ori_cfg``.
=========================  ==========================================================  ==============

Parameters of the partitions are their shape only: ``Cfg`` and the types everywhere; the port
set ``PortEn`` (``ori_pkg::port_en(Cfg, r)``) and the endpoint kind ``Kind`` (``Cfg.ep[r]``)
of a router node; the endpoint kind ``Kind`` of an NI; ``EpIsManager`` and ``Lite`` of a
crossing. The position is not a parameter. A router node takes ``strap_i``
(``ori_pkg::strap_t``): the node index (router index, the group bit of its error summary),
the chain index, the mesh coordinates (dimension-order route computation), the phase label
of each input port and the route table's reset entries (up-down). An NI takes ``node_i``, its
router index (the source of its flits, the destination its ejection port checks). ``ori_noc``
ties both from ``ori_strap_pkg::router_strap(Cfg, r)``, an elaboration-time function of the
configuration and the router index, as do ``ori_network`` and every bench that instantiates a
router, node or NI. The straps are quasi-static: tied to constants, never changing while the
clock runs; assertions check that they are stable and in range (``StrapStable``,
``StrapInMesh`` in the router; ``StrapNodeInRange``, ``StrapChainIsNode`` in the node;
``NodeInRange`` in the error log, flit port and ejection check; ``NodeIsKind`` in the NI).
Modules of equal shape are therefore one module: one layout for every instance, one generated
class in the simulator where the module is kept out of inlining (``dv/sim/verilator_sim.vlt``).

The route table's reset entries come in as straps; since a flop cannot reset to an input's
value on this platform (no asynchronous-load flop), each entry has a written flag that is
reset, and reads its strap until its first write (router document). The cost of the straps on
the route computation's single-cycle stage 1 is the router document's ("Modules",
``ori_router_route``).

A router of a smaller port set is not built as the full five-port router with its unused
ports tied: the router partition of the sensor hub (three ports) took 31,126 cells at
synthesis ("Figures" under "Layout"), and a five-port router, with two more input units
(the VC buffers are most of a router) and a five-by-five crossbar, would not stay within the
partition limit of 40,000 cells; the port set stays a parameter. Distinct partitions of the
sensor hub, from the parameters as tied in ``ori_noc``; the generated C++ of the ``top_hub``
build (``bash dv/run_test.sh top_hub``, with ``dv/sim/verilator_sim.vlt``) has the same count,
seven classes of ``ori_noc_router_node``, four of ``ori_noc_ni`` and three of
``ori_axi_cdc``:

==========================  ===============================================  ========
partition module            instances (router: ports, endpoint kind)          count
==========================  ===============================================  ========
``ori_noc_router_node``     router 0 (East, South, West; none)                1
``ori_noc_router_node``     routers 1 and 2 (Local, East, West; MI AXI4)      1
``ori_noc_router_node``     router 3 (Local, East, West; SI AXI4-Lite)        1
``ori_noc_router_node``     router 4 (North, East, West; none)                1
``ori_noc_router_node``     router 5 (Local, North, West; MI AXI4-Lite)       1
``ori_noc_router_node``     router 6 (Local, East, South; SI AXI4)            1
``ori_noc_router_node``     router 7 (Local, South, West; SI AXI4)            1
``ori_noc_ni``              MI AXI4 (routers 1, 2)                            1
``ori_noc_ni``              MI AXI4-Lite (router 5)                           1
``ori_noc_ni``              SI AXI4-Lite (router 3)                           1
``ori_noc_ni``              SI AXI4 (routers 6, 7)                            1
``ori_axi_cdc``             MI AXI4 (endpoints 0, 1)                          1
``ori_axi_cdc``             MI AXI4-Lite (endpoint 3)                         1
``ori_axi_cdc``             SI (endpoints 2, 4, 5; the SI crossing has no     1
                            AXI4-Lite variant)
``ori_noc_cfg``             the register unit                                 1
==========================  ===============================================  ========

15 partitions (19 before the straps, as counted from the parameters then). The aim of at most eight is not met: the hub's eight
routers have six different port sets, and the NIs and crossings four and three kinds. Routers
1 and 2 share one router partition; routers 1 and 3 differ only in the endpoint kind of their
status node (MI or SI).

Simulator. Verilator makes one class of each distinct module only where the module is kept
out of inlining (``dv/sim/verilator_sim.vlt``, which the sensor-hub top-level tests name and
the edge top-level tests do not). Edge top-level build of ``top_random_edge``'s test.f
(``bash dv/run_test.sh top_random_edge``; C++ bytes are those of the build folder's .cpp and
.h files; CPU of Verilator and the C++ compile together; the machine was shared, with a load
average of about 5 to 20 before and about 35 after, which inflates CPU time):

=================================================  ==============  ==========  ============
build                                              C++ bytes       build CPU   Verilator
=================================================  ==============  ==========  ============
before the straps (test.f as it is)                268,969,743     935.1 s     138.3 s
with the straps (test.f as it is: all inlined)     282,106,133     1,230.7 s   198.9 s
with the straps and ``verilator_sim.vlt``          188,335,200     not built   172.3 s
=================================================  ==============  ==========  ============

With everything inlined the straps save nothing: every instance is generated anyway, and the
C++ grows by 4.9 % (by reading, not analysed further: the route compares, the chain-stop and
ejection compares and the group-bit decoder against straps are logic that constants had folded
away). With the
control file the edge fabric's 16 routers are 9 classes (one per port set), its 16 router
nodes 13 (port set and endpoint kind) and its 16 NIs 3 (one per endpoint kind): 33 % less C++
than the inlined build. Its C++ compile and its simulation speed were not measured, so the
edge tests keep their test.f.

Clock domains
~~~~~~~~~~~~~

=====================================  ========================================================
unit                                   clock
=====================================  ========================================================
``ori_apb_cdc``                        ``clk_cfg_i`` (APB4 side), ``clk_noc_i`` (register side)
``ori_cfg``, ``ori_chain_stop``        ``clk_noc_i``
``ori_noc_router_node``                ``clk_noc_i`` (router behind its clock gate)
``ori_noc_ni``                         ``clk_noc_i`` (behind the NI clock gate)
``ori_axi_cdc`` of endpoint ``e``      ``clk_ep_i[e]`` (endpoint side), ``clk_noc_i`` (NI side)
=====================================  ========================================================

No other logic runs in an endpoint clock, and no signal crosses between clocks outside
``ori_axi_cdc`` and ``ori_apb_cdc``.

Reset tree
~~~~~~~~~~

* ``rst_noc_ni`` -> ``ori_rst_sync`` in ``clk_noc_i`` (in ``ori_noc``) -> ``ori_noc_cfg``
  (``ori_apb_cdc`` register side, ``ori_cfg``), every router node, every ``ori_noc_ni``.
* ``rst_cfg_ni`` -> ``ori_rst_sync`` in ``clk_cfg_i`` (in ``ori_noc_cfg``) -> ``ori_apb_cdc``
  (APB4 side).
* ``rst_ep_ni[e]`` and ``rst_noc_ni`` -> ``ori_axi_cdc`` of endpoint ``e``, which synchronizes
  both pin resets into both of its clocks and resets each side of its FIFOs while either is
  asserted (clock-domain crossing document). An endpoint reset therefore empties that
  endpoint's FIFOs on both sides and leaves the NI, the network and the other endpoints
  running; the NI itself is reset only by the NoC reset, and traffic is fenced by quiesce
  before an endpoint reset.
* ``scan_mode_i`` reaches every reset synchronizer (the two above and the four inside each
  ``ori_axi_cdc``), which then pass their pin reset.

The NoC-side FIFO reset of an ``ori_axi_cdc`` and the NoC reset of its NI come from separate
synchronizers of the same pin; they may release one NoC cycle apart. Either order is safe
provided that an NI in reset presents no valid: a FIFO side in reset neither presents nor
accepts a transfer (its valid resets low and its full flag high).

Status-chain order
~~~~~~~~~~~~~~~~~~

``chain[0]`` (``ori_cfg.chain_o``) enters the stop of router 0; the stop of router ``r``
drives ``chain[r+1]``; ``chain[N]`` returns to ``ori_cfg.chain_i``. Each stop has
its index on the strap ``chain = r`` (``ori_noc_node`` asserts that it equals the node
index), ``HasRouter = 1`` and ``HasNi = 1`` only where router ``r`` has an MI (the
only NI with node registers in this release), so an access to an SI or to a router without
an endpoint at offsets ``0x000 - 0x3FF`` is answered ``err`` by the stop.

Outputs left for the reliability unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nothing consumes these outputs in this release; ``ori_noc`` collects them, unchanged, as
``rel_*`` signals in one section, for the error capture, counters, interrupts and clock gates
of the reliability unit:

* ``rel_router_hdr_err``, ``rel_router_pl_err``: ``ori_network`` error events per router and
  input port;
* ``rel_ni_hdr_err``, ``rel_ni_pl_err``: error events of each NI ejection port, per endpoint;
* ``rel_ni_evt``: ``ori_pkg::ni_evt_t`` of each NI, per endpoint;
* ``rel_ctrl_clkgate_en``, ``rel_ctrl_err_report_en``: the CTRL fields of ``ori_cfg``.

The ports of section 10 of the architecture that belong to units not yet built
(``irq_error_o``, ``irq_timeout_o``, ``qreq_i``, ``qack_o``, ``scan_en_i``) are not in the
port list; they arrive with those units.

Wrappers, lint top and file lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ori_noc_edge`` (``RouteYx`` selects ``EdgeYxCfg``) and ``ori_noc_hub`` instantiate ``ori_noc``
with their configuration and types and add no logic. ``lint/ori_lint_top.sv`` instantiates
``ori_noc_edge`` (``CfgSel`` 0: XY, 1: YX) or ``ori_noc_hub`` (``CfgSel`` 2) and brings every
port out as plain vectors. ``rtl/ori_noc.f`` lists the whole design in compile order; the
synthesis settings expand it.

Timing constraints and flow settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/ori_noc.sdc`` serves both wrappers (by ``DESIGN_NAME``), in picoseconds, the unit of the
ASAP7 liberty files: ``clk_noc`` 2000, one ``clk_ep_<e>`` of 2500 per endpoint, ``clk_cfg``
10000. Each clock is its own asynchronous group, declared with ``-allow_paths`` so that the
crossing bounds apply: every path from one clock to another is bounded by
``set_max_delay -ignore_clock_latency`` of one destination period (gray pointers into the
first synchronizer flop; FIFO storage and APB transfer registers, held stable by their
handshake), and hold is not checked across clocks. Pin resets are false paths into their
synchronizers; ``scan_mode_i`` is held at 0 by case analysis (functional mode). Input and
output delays are 30 % of the period of each port's clock: APB4 ports on ``clk_cfg``, each MI
and SI bundle and endpoint reset on its endpoint clock, ``rst_noc_ni`` and ``scan_mode_i`` on
``clk_noc``.

``syn/config_hub.mk`` (layout gate) and ``syn/config_edge.mk`` (synthesis of the main
configuration) hold the OpenROAD flow settings for ASAP7. Both give the flow every memory macro
the RAM wrappers choose from (``syn/macros.mk``; see "Memories"); synthesis keeps the ones
instantiated. ``make synth`` runs the flow on both (see "Synthesis and timing").

Memories
--------

Every RAM goes through ``ori_tech_ram_1p`` (one port) or ``ori_tech_ram_2p`` (one write and one
read port, one clock), both with one cycle of read latency and a parameter ``Lanes`` of write
enables (``be_i`` / ``wr_be_i``, all lanes by default; ``Width`` a multiple of ``Lanes``). Under
``SYNTHESIS`` an array of at least 1,024 bits whose cheapest macro tiling has less liberty area
than its bits in flops (0.29 um2 per bit, the ``DFFHQNx1`` alone, before any write or read
multiplexing) is tiled from the ASAP7 platform's macros (architecture, section 11; the rule is
``ori_tech_pkg::ram_1p_macro_fits`` and ``ram_2p_macro_fits``, which callers may ask in every
build, so that a read stage is added only where a macro sits); every other array is flops: ``ori_tech_ram_1p_tiles`` from ``fakeram7_64x28``, ``_128x64``,
``_256x32`` or ``_2048x39`` (one port, chip and write enable, no write mask);
``ori_tech_ram_2p_tiles`` from ``fakeregfile_32x46``, ``_64x64`` or ``_128x64`` (one read and
one write port, both clocks tied to ``clk_i``, write mask driven all ones). The kind is the one
of least total macro area (liberty areas) for the array; banks tile the depth (upper address
bits), columns tile the width of each lane, so a lane never shares a macro word and a lane write
enable is the macro write enable of its columns: that is how the one-port macros, which have no
write mask, give byte enables. The bank of the last read is registered and selects the read
data; since the liberty files give no output value after an edge that is not a read, a register
keeps the read word and the wrapper holds it through idle and write cycles, as the flop array
does. A read of the word written in the same cycle (two-port) is undefined on the macro, and
no user does it (assertion ``NoReadOfWrittenWord`` in every user).

Simulation models of the macros (``dv/tech``, written from their liberty descriptions: pins,
active-high enables, setup and hold 50 ps, clock to output 218 ps, minimum period 157 ps, one
corner) make the read data unknown (random under Verilator's ``--x-assign unique``) after every
edge that is not a read and for a read of the word written at the same edge; delays are not
modelled. ``-f dv/tech/macro_models.f`` (which defines ``ORI_MACRO_MODELS``) switches every
wrapper that the rule puts into macros to the macro tiling in simulation. ``make lint`` elaborates the edge
fabric on the models with slang, ``make elab`` reads the macros' liberty files as black boxes,
and the tests ``ram_wrappers_macro`` and ``ram_wrappers_flops`` check both wrappers in six
shapes (every macro kind, banks, columns, eight byte lanes, a depth that is not a power of two)
against a reference array, on the models and on flops. No top-level test has run on the macro
models yet.

Arrays of each configuration and their implementation. The shapes of the RAM wrapper
instances are those of the elaborated design (slang with ``-D SYNTHESIS``, both
configurations, the wrapper's parameters and ``ori_tech_pkg`` decision printed from a scratch
copy of the wrapper); the macro kinds and counts are the wrapper's choice for those shapes, and
``make synth`` lists the macros it instantiates (see "Synthesis and timing"). Rows marked
"earlier count" are from an earlier elaboration count (``read_slang -D SYNTHESIS``, ``proc``,
flop bits per array summed over instances) of arrays that this change did not touch; they were
not counted again.

.. list-table::
   :header-rows: 1

   * - array (per instance: words x bits; instances edge / hub)
     - edge bits
     - hub bits
     - implementation
   * - SI pending-write store (edge 128 x 71, hub 48 x 71; 8 / 3)
     - 72,704
     - 10,224
     - register files: edge two ``fakeregfile_128x64`` per SI, hub four ``fakeregfile_32x46``
       per SI (two banks of two columns)
   * - MI R buffer (edge 128 x 76, hub 32 x 44; 8 / 3)
     - 77,824
     - 4,224
     - register files: edge two ``fakeregfile_128x64`` per MI, hub one ``fakeregfile_32x46``
   * - MI W buffer data, store-and-forward (edge 32 x 64, hub 32 x 32; 8 / 3)
     - 16,384
     - 3,072
     - register files: edge two ``fakeregfile_32x46`` per MI, hub one (read at the pop; the
       registered read is the W packer's beat register)
   * - MI W buffer strobes, WUSER, WLAST, segment index and strobe flag (edge 32 x 16, hub
       32 x 12)
     - 4,096
     - 1,152
     - flops (read ahead of the head by the W packer)
   * - SI R beat queue, store-and-forward (edge 32 x 64, hub 32 x 32; 8 / 3)
     - 16,384
     - 3,072
     - register files: edge two ``fakeregfile_32x46`` per SI, hub one (read at the pop)
   * - CDC FIFOs, five channels of 8 entries per endpoint (edge 8 x (70 + 74 + 70 + 11 + 76),
       hub 8 x (70 + 38 + 70 + 11 + 44); 16 / 6)
     - 38,528
     - 11,184
     - flops (two clocks; architecture, section 11)
   * - MI address regions (16 x (20 + 20 + 5) base, limit, destination; 8 / 3)
     - 5,760
     - 2,160
     - flops
   * - router VC buffers (edge 192 of 6 x 97, hub 72 of 4 x 61), earlier count
     - 111,744
     - 17,568
     - flops (read in the cycle a flit arrives)
   * - NI ejection buffers (edge 48 of 6 x 71, hub 18 of 4 x 38), earlier count
     - 20,448
     - 2,736
     - flops
   * - SI W issue queue (edge 8 of 18 x 75, hub 3 of 18 x 39), earlier count
     - 10,800
     - 2,106
     - flops (below 1,024 bits per instance on the hub; on the edge 1,350 bits read in the
       cycle of the pop, not a registered read)
   * - NI injection queues, earlier count
     - 6,816
     - 1,368
     - flops
   * - error-log nodes (counters, capture, injection masks), earlier count
     - 21,362
     - 7,237
     - flops

Before this change the SI pending-write store of the hub, the MI R buffer of the hub, the MI W
buffer data and the SI R beat queue were flops (the wrapper's threshold was 4,096 bits, and the
two store-and-forward buffers were read combinationally), and the crossings held two whole
bursts on the W channel at an MI and the R channel at an SI (32 entries).

Synthesis and timing
--------------------

``make synth`` (``syn/synth.mk``; outside CI, start it in the background) runs, per
configuration (``SYNTH_DESIGNS = edge hub``), the stock OpenROAD flow with
``syn/config_<d>.mk`` through synthesis and floorplan in ``build/synth/<d>``, and then
``syn/ori_synth_report.tcl`` inside the flow (``make run``): it loads the floorplan with the SDC
as it is, and writes ``build/synth/<d>/synth_report.txt``: cells and area per top-level unit
(routers, MIs, SIs, AXI and APB crossings, NI flit ports, register unit, chain stops, error logs,
counter nodes, reset synchronizers, counted from the instance names of the floorplan netlist,
tap cells left out, with the synthesis chip area of ``synth_stat.txt`` beside them), the macro instances, the
worst setup slack per clock at WC and the worst hold slack per clock at BC, and the ten worst
setup paths at WC with start and end points. Before placement the reset trees are unbuffered,
so recovery and removal checks are off and only data pins are timed. A missing report, report
section, clock without a timed path or instance of no unit fails the target. Synthesis is
hierarchical (``SYNTH_HIERARCHICAL = 1`` in the flow settings): every module above
``SYNTH_MINIMUM_KEEP_SIZE`` (2,000 NAND2 equivalents) keeps its hierarchy, so that ABC's
technology mapping runs per unit instead of on the whole flattened fabric (a flat run of the
hub spent more than 45 minutes in mapping without finishing); smaller modules are flattened
into their parents, and the timing run reads the netlist flattened. The slang front end gives
every instance a module of its own, so each unit is still optimized with its own parameters.

What was run: ``make synth SYNTH_DESIGNS=hub`` completed (about 57 minutes of synthesis and
35 of floorplan and report on a machine shared with simulator builds). Figures (README,
"Measured results"): 676,672 cells, 90,500 um2 (synthesis 92,706 um2, 44 % of it in
sequential cells), no macro; worst setup slack of clk_noc at WC +2.9 ps, endpoint clocks
+1,341 ps, clk_cfg +6,784 ps; worst hold slack at BC +28.3 ps. The ten worst setup paths all
run from the AXI4-Lite SI's AR splitter (its order FIFO read pointer) into the read tracker's
timer counters. These figures are before placement: wire delay and the clock tree are not in
them, so paths with little slack now are expected to fail after layout.

The edge fabric's synthesis completed (2 h 38 min of Yosys, 4.6 GB peak, on the shared
machine); its floorplan had not finished when its netlist was timed with
``make synth SYNTH_DESIGNS=edge SYNTH_STAGE=1_synth`` (the same report on the synthesized
netlist; on the hub that reading gives -1.1 ps where the floorplan gives +2.9 ps). Figures:
2,281,630 cells, 329,502 um2 (44 % sequential), 32 register-file macros (fakeregfile_128x64,
two per MI R buffer and per SI write store); worst setup slack of clk_noc at WC +174.8 ps,
endpoint clocks +1,346 ps, clk_cfg +6,784 ps; worst hold slack at BC -1.9 ps on clk_noc at a
macro's write-data pin (the fakeregfile models ask 50 ps of hold; before clock-tree synthesis
and hold repair), +30.8 ps elsewhere. The ten worst setup paths end at the NI clock gates'
enables and hysteresis registers (from the SI crossings' R FIFO read pointers and the
AXI4-Lite SI's AR splitter) or at the SI write store's order counter. Cells per unit: routers
667,697 (16, about 41,700 each), MIs 402,739 (8), SIs 417,261 (8), AXI crossings 370,565 (16),
NI flit ports 167,014 (16), error logs 160,054 (16), counter nodes 82,785 (16).

Cells per unit of the hub (report of ``make synth``): routers 138,039 (8, about 17,300 each),
MIs 161,473 (3, about 53,800 each: address decoder about 12,400, response merge 12,800,
tag table 8,600), SIs 156,436 (3, about 52,100 each: pending-write store in flops about
24,500), AXI crossings 91,898 (6, about 15,300 each, about 2,800 flops of FIFO each), error
logs 62,334 (8), counter nodes 36,883 (8), NI flit ports 14,083 (6), top-level logic 13,369,
chain stops 1,240, register unit and APB crossing 793.

Area changes to the interfaces and crossings since those figures (the hub's units above the
layout gate's 40,000-cell partition limit, and the hub as a whole, which the layout's run
time follows; the target for this change is every unit of the hub below 40,000 cells and the
hub at most 338,000 cells). Per unit, the largest contributors of the figures above and what
changed:

.. list-table::
   :header-rows: 1

   * - unit (hub instances)
     - cells before (``make synth``, above)
     - largest contributors before
     - change
   * - MI (3)
     - about 53,800 each
     - address decoder about 12,400 (2 lookups x 16 regions x 2 comparators of 32 bits,
       16 x 69 region flops), response merge about 12,800 (R buffer of 32 x 44 bits in flops
       with its read multiplexer), tag table about 8,600
     - regions at 4 KiB granularity: 64 comparators of 20 bits, 16 x 45 region flops; R buffer
       in one ``fakeregfile_32x46``; W buffer doubled to two bursts (32 entries), its WDATA in
       one ``fakeregfile_32x46`` (the W packer's beat register of 32 flops removed), strobes
       and segment state 32 x 12 bits in flops
   * - SI (3)
     - about 52,100 each
     - pending-write store in flops about 24,500 (48 x 71 bits with its write decode and read
       multiplexer)
     - store in four ``fakeregfile_32x46``; R beat queue (32 x 32 bits, flops with a 32-to-1
       read multiplexer) in one ``fakeregfile_32x46``
   * - AXI crossing (6)
     - about 15,300 each
     - FIFO storage about 2,800 flops each, with the read multiplexers; the W FIFO at an MI and
       the R FIFO at an SI 32 entries
     - every FIFO 8 entries: 24 entries fewer on one channel (W, 38 bits, at an MI; R, 44
       bits, at an SI), about 900 to 1,100 flops and their multiplexer inputs fewer each
   * - clock gates of the NIs and routers
     - (in the units)
     - enable through the NI's and the router's idle terms
     - enable from registers only (see "Clock gating"); no area change intended

Figures after the change. What was run: ``make synth SYNTH_DESIGNS=hub SYNTH_STAGE=1_synth``
completed on the RTL of the area changes (54 min of Yosys, 1.46 GB peak, on the shared
machine; the report times the synthesized netlist, not a floorplan, so its figures sit one
stage earlier than the before column, which is the floorplan-stage run above). That run
predates the counter change below. Cells per unit instance (report section "unit
instances"), the targets of this change beside them:

.. list-table::
   :header-rows: 1

   * - unit (hub instances)
     - cells before (``make synth``, floorplan, above)
     - cells after (``make synth SYNTH_STAGE=1_synth``)
     - target
     - result
   * - MI AXI4 (endpoints 0, 1)
     - about 53,800 each
     - 40,597 and 40,621
     - below 40,000 each
     - missed, by 597 and 621 cells
   * - MI AXI4-Lite (endpoint 3)
     - about 53,800
     - 39,614
     - below 40,000
     - met
   * - SI AXI4-Lite (endpoint 2)
     - about 52,100
     - 32,059
     - below 40,000
     - met
   * - SI AXI4 (endpoints 4, 5)
     - about 52,100 each
     - 28,478 and 28,540
     - below 40,000 each
     - met
   * - AXI crossing (6)
     - about 15,300 each (91,898)
     - 10,168 to 10,675 (62,677)
     - below 40,000 each
     - met
   * - router (8)
     - about 17,300 each (138,039)
     - 17,008 to 17,300 (137,307)
     - below 40,000 each
     - met
   * - error log (8)
     - 62,334 in all
     - 6,257 to 8,230 (61,581)
     - below 40,000 each
     - met
   * - counter node (8)
     - 36,883 in all
     - 2,471 to 5,399 (32,119)
     - below 40,000 each
     - met
   * - NI flit port (6)
     - 14,083 in all
     - 3,431 to 3,553 (20,846)
     - below 40,000 each
     - met
   * - register unit, APB crossing
     - 793
     - 1,336 and 225
     - below 40,000
     - met
   * - chain stops (8), top-level logic
     - 1,240 and 13,369
     - 1,168 and 13,743
     - (not units of their own)
     -
   * - hub
     - 676,672 (92,706 um2)
     - 540,975 (75,877 um2 synthesis area, 41 % sequential)
     - at most 338,000
     - missed, by 202,975 cells

The cells of a unit are counted from the instance names of the synthesized netlist. The
synthesis keeps the hierarchy of modules above 2,000 NAND2 equivalents and names the mapped
cells of the flattened modules by the module that holds them, so the chain stops (146 cells,
their flops only) and the NI flit ports' injection side (its flops) lose their combinational
cells to the top-level logic; the two before columns were counted the same way.

Other figures of the same run: 21 register-file macros (``fakeregfile_32x46``: per MI the R
buffer and the W buffer data, per SI the R beat queue and four for the write store); worst
setup slack at WC: clk_noc +290.5 ps (from SI 4's crossing R FIFO read pointer into its NI
clock gate's hysteresis register), endpoint clocks +1,346.4 ps or more, clk_cfg +6,790.9 ps;
worst hold slack at BC: clk_noc +1.4 ps at a write-data pin of SI 2's write-store macro (before
clock-tree synthesis and hold repair), +30.8 ps on the other clocks. The edge fabric was not
synthesized again: with the memory of the shared machine at 1 to 4 GB free during this run and
its earlier synthesis at 2 h 38 min and 4.6 GB, it could not finish in the time available.

Largest contributors per unit: cells of the modules that synthesis keeps (``synth_stat.txt`` of
the run above; a module's own cells, without its kept submodules) and, for flops, multiplexers
and compares, the word-level counts of ``syn/ori_synth_units.py`` (which ``make synth`` now
runs as its last step, writing ``build/synth/<d>/synth_units.txt``; for this run it was run by
hand on that run's coarse netlist). Multiplexer bits are two-input multiplexer bits before
technology mapping, so constant inputs (absent ports, unmapped register words) still count.

.. list-table::
   :header-rows: 1

   * - unit (cells)
     - largest contributors (cells of kept modules)
     - flops, multiplexers, compares (coarse netlist)
   * - MI AXI4, endpoint 0 (40,597)
     - tag table 8,803; address decoder 7,848; MI logic outside kept modules (packers, issue,
       W packer, events, quiesce) 6,836; response merge 4,698; timeout unit 4,370; W buffer
       4,242; request front end 3,010; R buffer control 790
     - 3,229 flop bits and 1,970 array bits in flops; 11,310 mux bits, of them 6,084 in the tag
       table and 2,894 in the W path; 430 equality compares; 2,899 adder and magnitude-compare
       bits (the decoder's 64 bound compares of 20 bits among them)
   * - SI AXI4, endpoint 4 (28,478)
     - SI logic outside kept modules 7,734; write store 6,080 (its four macros and 472 cells of
       tiling); read tracker 4,855 and its timer 2,106; write-response tracker 4,099 and its
       timer 2,106; R buffer control 1,026
     - 3,153 flop bits, 1,402 array bits; 5,218 mux bits (write store 1,704, read tracker
       1,521, write-response tracker 1,206); 210 equality compares
   * - AXI crossing, endpoint 0 (10,636)
     - five CDC FIFOs of 8 entries (no kept submodule)
     - 1,864 FIFO storage bits and 199 pointer and synchronizer flops
   * - router 1 (17,292)
     - three input units 4,723, 4,802 and 4,753; allocators, crossbar, output units, route
       table and clock gate 3,014
     - 3,107 flop bits: 904 per input unit (732 of them VC buffers, 3 VCs x 4 x 61 bits), 88
       route table; 6,108 mux bits, 1,670 per input unit; 271 equality compares
   * - error log 1 (8,230)
     - counters 3,749 (32 counters of 16 bits); event entry registers, injection registers,
       capture and read multiplexer 4,481
     - 1,048 flop bits (counters 514, entry registers 261, injection 236, capture 37); 3,491
       mux bits, 1,607 of them the register read multiplexer
   * - counter node 1 (5,278)
     - 22 counters of 32 bits with the read multiplexer (no kept submodule)
     - 781 flop bits; 2,790 mux bits, 2,048 of them the 64-word read multiplexer
   * - NI flit port, endpoint 0 (3,431)
     - ejection side 3,127 (ejection buffers, SECDED check); injection side: its 82 flops
     - 139 flop bits, 684 array bits; 478 mux bits

Area cut measured and not kept: loading the counters of the counter node (``ori_cnt_acc``)
and of the error log (``ori_err_log_cnt``) every cycle instead of through a load enable (an
add of zero holds the count) removes the enable multiplexer in front of each counter flop:
with the flow's synthesis step and the ``router_node`` partition settings the partition went
from 31,126 to 30,706 cells (4,331.9 to 4,314.0 um2; counter node 5,212 to 4,913, error-log
counters 3,737 to 3,586), about 1.3 %. It is not in the RTL: the coding standard gives
datapath registers an enable, and the saving does not change whether any target is met.
Two synthesis settings were tried on the same partition and not kept: ABC's area script
(``ABC_AREA = 1``) gave 35,547 cells instead of 31,126, and dropping the flow's Kogge-Stone
adder map gave 31,129.

What the figures say about the targets: every unit except the two AXI4 MIs is below 40,000
cells; the AXI4 MIs are 1.5 % above, with the tag table, the address decoder and the MI's own
logic as the largest parts. The hub, at 540,975 cells, is 60 % above the 338,000-cell target;
the routers (137,307), MIs (120,832) and SIs (89,077) are 64 % of it, the status nodes (error
logs, counter nodes, chain stops: 94,868) another 18 %. No cut that keeps every feature, check
and latency cycle closes that gap; reaching it needs changes of the specification (fewer
outstanding transactions, fewer address regions, narrower counters) or of the router's and
NIs' structure, which are not made here (known-issues list).

AXI4 MI of the sensor hub
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-mi`` (``syn/synth.mk``; outside CI) synthesizes one AXI4 MI of the hub with its
NI flit port (``syn/mi/ori_syn_mi.sv``, the MI as ``ori_noc_ni`` joins it; ``SYNTH_MI_NODE``
selects router 1 or 2, ``SYNTH_MI_NODE=5 SYNTH_MI_LITE=1`` the AXI4-Lite MI) hierarchically as
``make synth`` does, and prints the cells per kept module. Cells of router 1's MI before and
after sharing one address compare port between AW and AR and keeping a head flag per
outstanding slot (AXI network interface document, "Request path"); the baseline was measured
with the same wrapper on a copy of the earlier RTL:

=============================================  ===========  ===========
instance                                       before       after
=============================================  ===========  ===========
tag table (``u_tags``)                         8,619        7,721
address decoder (``u_decode``)                 7,937        6,121
MI own logic (``u_ni_mi``)                     6,725        6,765
response merge                                 4,777        4,722
W buffer                                       4,472        4,267
timeout unit                                   4,410        4,381
request front end                              3,011        3,478
R buffer control                               789          789
**MI**                                         **40,740**   **38,244**
flit port, ejection side                       3,157        3,157
flit port, injection side (the wrapper's top)  1,566        1,566
**MI with its flit port**                      **45,463**   **42,967**
=============================================  ===========  ===========

Router 2's MI: 40,740 to 38,244, with its flit port 45,449 to 42,953; the AXI4-Lite MI (router
5): 39,292 to 36,984, with its flit port 44,274 to 41,966. The wrapper counts the same RTL about
140 cells above ``make synth``'s per-instance figures (40,597 and 40,621 for the MI alone).
The partition aim of 36,000 cells and the requirements' limit of 40,000 are missed for the MI
with its flit port (known-issues list). The timing of the shared compare path was not measured
(synthesis only). The MI changes were measured with the AXI5 extensions absent (the hub has
none); they were made before the AXI5 and torus changes, on which ``make synth-mi`` was not
rerun.

Router area with the link layer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The edge-compute fabric ships with the link layer with retry on every link, the sensor hub
without it (link document, "Configuration"). ``make synth-router`` (``syn/synth.mk``; outside
CI) synthesizes one edge-compute router, router 5 with all five ports, with the stock flow's
synthesis step, flat, from the wrapper ``syn/router/ori_syn_router.sv`` (``ori_router`` of
``EdgeCfg`` with ``link_retry`` set to 0 or 1, the links as ports), once with each setting,
and prints the cell count and the synthesis area from the flow's statistics:

=================================  ============  ===================
router 5 of the edge fabric        cells         area (synthesis)
=================================  ============  ===================
``link_retry = 0``                 52,141        7,883.1 um2
``link_retry = 1`` (as shipped)    64,861        9,659.0 um2
=================================  ============  ===================

With the link layer the router has 12,720 cells (24.4 %) and 1,775.9 um2 (22.5 %) more:
per output port a replay buffer of four flits in flops, the backward-word check and the
credit counters; per input port the control-word and payload checks, the cumulative
counts and the backward register. Measured on this machine under a load average of about
25 on 8 cores, about 16 minutes of wall time per run. The ``link_retry = 0`` figure is from
a run on the RTL of this change before two comment and formatting edits of NI files that the
router does not read; its rerun was stopped to save the shared machine's memory.

The router alone is counted: the link-layer log of the status node (about 4,100 cells per
router position by the known-issues list's figure, not measured by this target) and the NI
flit ports' senders and receivers come on top. ``make synth`` of the whole edge fabric with the
link layer has not been run (known-issues list).

Layout plan for the sensor hub (the layout gate, ``make pnr``): the gate takes the hub whole if
its synthesized cell count is at most 40,000, otherwise in partitions of at most 40,000 cells
each; at 540,975 cells it goes in partitions (see "Layout", "Partitions").

Layout
------

``make pnr`` (``syn/pnr.mk``; outside CI, hours: start it in the background) is the layout
gate on the sensor hub. Its steps, in this order and one at a time:

1. Per partition ``p`` of ``PNR_PARTS`` (default: every folder of ``syn/pnr`` with a
   ``config.mk``, the 15 partitions below): ``syn/ori_pnr_part.sh`` runs the stock OpenROAD
   flow with ``syn/pnr/<p>/config.mk`` (shared settings in ``syn/pnr/block.mk``: the slang
   front end and hierarchical synthesis as in ``make synth``, the memory macros of
   ``syn/macros.mk``, corners WC and BC) from RTL through synthesis, floorplan, placement,
   clock-tree synthesis, global and detailed routing and the flow's final report. Then
   ``syn/ori_pnr_signoff.tcl``, run inside the flow, loads the routed database with the
   parasitics the flow extracted, propagates the clocks and writes ``ori_signoff.txt`` in the
   partition's report folder (cells and area with physical-only cells left out, utilization,
   signal nets without routed wires, data ports without an input or output delay, worst and
   total negative setup slack and worst hold slack at WC and BC, worst setup slack per clock)
   and the routed design's delays at both corners (``6_final_WC.sdf``, ``6_final_BC.sdf``).
   ``PNR_TARGET=5_1_grt`` stops a partition after global routing; ``PNR_CORES`` (default 2)
   sets the flow's threads.
2. ``pnr-smoke``: the netlist smoke test of every partition of ``PNR_PARTS`` (below).
3. ``pnr-table`` (``syn/ori_pnr_table.py``): one row per partition from ``ori_signoff.txt``,
   the detailed router's violation report (``5_route_drc.rpt``) and the step logs, then per
   partition and step its time, CPU time and peak memory, and the totals of time and CPU
   over every step listed (the time and CPU of a full run from nothing, one layout at a
   time). It fails on a missing file or report line, a line it cannot parse, an unrouted net,
   a router DRC violation, a port without delay, or negative setup or hold slack at WC or BC.
4. ``pnr-top``: the top level ``ori_noc_hub`` placed and connected from the partitions. It
   fails, with its reason (see "Not yet laid out").

Result cache. Each partition is laid out in an entry of ``ORI_PNR_CACHE`` (default
``/var/tmp/ori_pnr_cache``, outside the work tree), ``<p>-<key>``: the key is a SHA-256 over
the contents of every repository file the partition's flow reads (the RTL of ``rtl/``, which
``rtl/ori_noc.f`` lists whole; ``syn/pnr/block.mk``, the bindings ``syn/pnr/*.sv``, the
partition's ``config.mk`` and SDC, ``syn/macros.mk``) and the flow's version (the OpenROAD
and Yosys version lines, the flow's Makefile, scripts and ASAP7 platform settings). The entry
holds a snapshot of those files, dated 2000-01-01 so that the flow's own make rules never
find a source newer than a result, and is the flow's work folder: a partition whose entry is
complete is not laid out again, one that stopped resumes at its first missing step result
(the flow's step targets), and any change of a source gives a new entry. ``build/pnr/<p>``
links to the entry last used. The sign-off step reruns when ``syn/ori_pnr_signoff.tcl``
changes. Since the key covers the whole ``rtl/`` folder, any RTL change lays every partition
out again.

Partitions
~~~~~~~~~~

The partitions are the RTL's modules ``ori_noc_router_node``, ``ori_noc_ni``,
``ori_axi_cdc`` and ``ori_noc_cfg`` ("Partitions and straps" under "Top-level
microarchitecture"). The flow's top module takes value parameters only (slang's ``-G``, which
the flow uses, leaves a type parameter at its default: checked with ``ori_noc_cfg``), so each
kind has a binding in ``syn/pnr``: ``ori_pnr_hub_router_node``, ``ori_pnr_hub_ni``,
``ori_pnr_hub_axi_cdc`` and ``ori_pnr_hub_cfg``, each one instance of the partition module
with ``HubCfg`` and the hub's types, every port passed through by name, no logic and no other
instance. The shape parameters come from the partition's ``VERILOG_TOP_PARAMS``:

=====================  =========================================================  ===========
partition              instances (shape)                                          top module
=====================  =========================================================  ===========
``router_node_r0``     router 0 (``PortEn`` 5'b11100: East, South, West; none)    router node
``router_node_r1``     routers 1, 2 (5'b10101: Local, East, West; MI AXI4)        router node
``router_node_r3``     router 3 (5'b10101; SI AXI4-Lite)                          router node
``router_node_r4``     router 4 (5'b10110: North, East, West; none)               router node
``router_node_r5``     router 5 (5'b10011: Local, North, West; MI AXI4-Lite)      router node
``router_node_r6``     router 6 (5'b01101: Local, East, South; SI AXI4)           router node
``router_node_r7``     router 7 (5'b11001: Local, South, West; SI AXI4)           router node
``ni_mi``              NIs of endpoints 0, 1 (MI AXI4)                             NI
``ni_mi_lite``         NI of endpoint 3 (MI AXI4-Lite, router 5)                  NI
``ni_si_lite``         NI of endpoint 2 (SI AXI4-Lite, router 3)                  NI
``ni_si``              NIs of endpoints 4, 5 (SI AXI4)                            NI
``axi_cdc_mi``         crossings of endpoints 0, 1 (``EpIsManager`` 1, ``Lite`` 0)  crossing
``axi_cdc_mi_lite``    crossing of endpoint 3 (1, 1)                              crossing
``axi_cdc_si``         crossings of endpoints 2, 4, 5 (0, 0)                      crossing
``cfg``                the register unit                                          ``cfg``
=====================  =========================================================  ===========

The port sets and endpoint kinds are those of ``ori_pkg::port_en`` and ``HubCfg.ep``, printed
by a simulation of those functions; the endpoint numbers follow ``ori_pkg::ep_router``
(endpoint 2 is router 3's SI AXI4-Lite, endpoint 3 router 5's MI AXI4-Lite).

Constraints: each partition has an SDC (``syn/pnr/<p>/<p>.sdc``) derived from the top-level
one (``syn/ori_noc.sdc``): the same clock periods (NoC 2,000 ps, endpoint 2,500 ps,
configuration 10,000 ps), the same crossing bounds, reset false paths and test-mode case
analysis, each exception with its reason, and on every other port an input or output delay of
30 % of its clock's period, the top level's fraction. The position straps (``strap_i`` of a
router node, ``node_i`` of an NI) are tied to constants at the top and never change while the
clock runs, so no path starts at them (a false path from those ports). The SI crossing has
its manager side in the NoC domain and its subordinate side in the endpoint domain, the MI
crossings the reverse. Every partition boundary is registered on at least one side
(architecture, "Physical design"), so the registered side needs only its clock-to-output
delay and the wire out of its 30 % and the logic side has the other 70 %; the top-level
timing run is what checks that budget across a boundary, and it has not run.

Memory macros: the NI partitions hold the arrays that the architecture ("Memories") maps to
register-file macros (SI pending-write stores and R beat queues, MI R buffers and W buffer
data); the router nodes, crossings and register unit hold none.

Figures
~~~~~~~

Figures of the partition modules' settings (the machine shared with six simulator-building
sessions, load average 16 to 33 on 8 cores and 1 to 2 GB of memory free for most of the run,
so wall times are inflated several times; the CPU times are the figures to compare).

Synthesis of the partitions (``syn/ori_pnr_part.sh run <p> <cache> 1 1_synth``, one thread,
one after the other; ``synth_stat.txt`` of each; cells and synthesis area):

=====================  ======  ==========  ============  ==============================
partition              cells   area um2    sequential    synthesis step (wall)
=====================  ======  ==========  ============  ==============================
``router_node_r0``     27,540  3,808.7     41.5 %        10 min 53 s
``router_node_r1``     32,170  4,445.8     41.9 %        14 min 20 s
``router_node_r3``     30,971  4,295.6     41.9 %        13 min 5 s
``router_node_r4``     27,579  3,824.7     41.3 %        9 min 47 s
``router_node_r5``     32,020  4,427.4     42.0 %        13 min 3 s
``router_node_r6``     30,069  4,209.8     42.8 %        8 min 40 s
``router_node_r7``     30,739  4,285.7     42.0 %        7 min 14 s
``axi_cdc_mi``         10,300  1,476.6     50.9 %        1 min 57 s
``axi_cdc_mi_lite``    10,278  1,471.6     51.0 %        2 min 16 s
``axi_cdc_si``         10,372  1,458.8     51.0 %        2 min 6 s
``cfg``                2,654   397.3       51.8 %        48 s
=====================  ======  ==========  ============  ==============================

The four NIs were not synthesized in the time of this run (their synthesis was queued
behind the others and stopped at the end of the session); every router node is within the partition limit of
40,000 cells.

The register unit as laid out before the partition modules (its earlier wrapper, the same
``ori_apb_cdc`` and ``ori_cfg``; ``make pnr-part-cfg PNR_PARTS=cfg PNR_CORES=2``, started
before the partition modules were merged): the flow ran through detailed routing, fill and its
final report, then stopped at the GDS merge, because the partition's settings were changed to
the new top module while it ran (the merge looked for a cell of the new name in the old
layout; a run from the cache works on a snapshot of its settings, so this cannot recur there).
The sign-off step was run by hand on the routed database. ``ori_pnr_table.py``:

=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====
partition  cells  area um2  util %  WNS WC    TNS WC  hold BC  DRC  unrouted  run time  peak
=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====
``cfg``    2,760  409.8     31.6    +1,050.4  0.0     +27.4    0    0         1:32:52   3.15
=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====

The same figures as the earlier sign-off of the same RTL. Per step (wall, CPU, peak): synthesis
11 s; floorplan 32 s in four steps; placement 1 min 17 s; clock-tree synthesis 25 s, 0.34 GB;
global routing 1 min 51 s (3 min 23 s CPU), 0.45 GB; detailed routing 1 h 23 min 1 s
(32 min 58 s CPU), 3.15 GB; fill and final report 3 min 58 s; sign-off 1 min 3 s. The whole
run: 1 h 32 min 52 s of wall time and 40 min 38 s of CPU, detailed routing 88 % of the wall
time.

The register unit ``ori_noc_cfg`` (2,654 cells at synthesis) was started in the cache after
that run (``make pnr-part-cfg PNR_CORES=2``); it passed synthesis, floorplan, placement, clock-tree synthesis
and global routing (27 min 14 s of wall time, 8 min 3 s of CPU, peak 0.45 GB; global routing
9 min 10 s) and was stopped in detailed routing at the end of the session; its cache entry
resumes from global routing, so its sign-off and smoke test are not measured.

Smoke test (``dv/tb/netlist/run_netlist_smoke.sh`` on the routed register unit above, with the
RTL of that run, 2,000 NoC cycles and 399 configuration cycles): WC and BC both passed, 2,399
samples each, 250,909 known netlist bits compared, 12,657 X bits, 246 toggles of the netlist's
outputs, no difference. Check of the test (``pnr-smoke-plant``'s steps on that netlist):
the copy with the deliberate test bug (the buffer driving ``clkgate_en_o``
made an inverter) failed with 2,000 differences, every NoC cycle on that bit, so the check
passed; that bug inverts an output the stimulus holds at one value, the weakest kind, and no
bug on an internal gate has been tried. On a global-routed netlist of the same partition with estimated parasitics the same
comparison passed and its deliberate test bug gave 2,000 differences, all on ``clkgate_en_o``.
Speed: about 10 NoC cycles per second of CPU for this partition of 2,760 cells on the loaded
machine; a router node (about 31,000 cells) would take about an hour for 4,000 cycles.

The edge fabric's ``make synth SYNTH_DESIGNS=edge SYNTH_STAGE=1_synth SYNTH_CORES=2`` (RTL
before the partition modules, link layer on) was started at 02:34 UTC and was still in Yosys
(flattening) at 04:25 after 1 h 51 min of wall time and about 25 minutes of CPU: its cells per
unit and the paths of ``make synth-paths-edge`` are not measured.

Earlier figures:

Second run of ``make pnr-part-router_node PNR_PARTS=router_node PNR_CORES=2`` (started at
18:36 UTC, with the static pattern rule of
``syn/pnr.mk``; one layout on the machine at a time; the machine shared with six other
engineers' builds, load average 20 to 32 on 8 cores and 1 to 10 GB of memory free, so wall
times are inflated several times). Figures from the flow's own step logs and reports:

=====================================  ==============================================
step of ``router_node``                figure
=====================================  ==============================================
synthesis (``synth_stat.txt``)         31,126 cells, 4,331.9 um2 (43 % sequential),
                                       1 min 41 s, 0.2 GB
floorplan, placement                   1 min 43 s and 11 min 27 s, peak 0.9 GB
clock-tree synthesis                   3 min 36 s, 0.8 GB; worst setup slack +276.9 ps,
                                       no negative slack (flow's report, WC)
global routing with its repair         44 min 53 s, 1.1 GB; worst setup slack +199.4 ps,
                                       no negative setup slack (WC), worst hold slack
                                       +33.1 ps (BC), both on the flow's estimated
                                       parasitics
detailed routing                       failed: killed by the machine's out-of-memory
                                       killer after 48 min 42 s at 7.25 GB (20:29
                                       UTC), in its first iteration at 20 % with no
                                       violation so far (3.2 GB at 10 %, 6.0 GB at
                                       20 % by the router's own count), the largest
                                       process on a machine with less than 0.1 GB
                                       free
=====================================  ==============================================

So ``make pnr-part-router_node`` failed, like the first run (ended by the same killer in
global routing), and no router partition has reached sign-off: the best slack after routing,
the DRC count, the sign-off timing at WC and BC, its ``pnr-table`` row and ``pnr-smoke`` on
the routed netlist are not measured (``make pnr-smoke`` ran and failed: no netlist). The
killer had also ended another engineer's compiler at about 19:30. The detailed router's memory
grew from 3.2 GB at 10 % of its first iteration to 7.25 GB, far above the 1.1 GB of global
routing and the tool notes' figure for this size; why was not examined. A rerun by that target
would start again from synthesis (the RTL has changed since) and needs that memory free.

The register unit ``cfg`` was laid out next (``make pnr-part-cfg PNR_PARTS=cfg
PNR_CORES=2``, started when the router's run had failed; 2,684 cells at synthesis). Its flow
ran through detailed routing (715 violations after the first iteration, 3 after the fifth, 0
at the end) and its final report; the sign-off step then failed on a fault of ``syn/pnr.mk``
(``/usr/bin/time`` was handed the variable assignment that starts the flow command, so it
could not start it; this fault stopped every partition's sign-off), fixed, and the same target
rerun for the sign-off alone. ``make pnr-table PNR_PARTS=cfg``:

=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====
partition  cells  area um2  util %  WNS WC    TNS WC  hold BC  DRC  unrouted  run time  peak
=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====
``cfg``    2,760  409.8     31.6    +1,050.4  0.0     +27.4    0    0         0:25:17   3.2
=========  =====  ========  ======  ========  ======  =======  ===  ========  ========  ====

Slack in ps; run time h:mm:ss, the sum of the flow's steps and the sign-off; peak memory in
GiB (the detailed routing's 3,355,352 KB). From ``ori_signoff.txt``: hold at WC +60.3 ps, setup at BC
+1,242.2 ps, worst setup slack per clock at WC clk_noc +1,179.3 ps and clk_cfg +7,058.4 ps,
every port with a delay, every signal net routed. The register unit meets the gate's
conditions as a partition. The MI crossing (``axi_cdc_mi``: 10,300 cells and 1,476.6 um2 at
the partition's synthesis; 15,757 before the crossing
changes; ``make synth`` counts 10,636 for the same crossing inside the hub) was synthesized
only: its layout was not started, since it could not end by the time this was
written. Total run time of ``router_node``: 1 h 4 min of flow steps through global routing
and 48 min 42 s of detailed routing until it was killed, 1 h 52 min in all; peak memory
7,250,688 KB (detailed routing). Detailed routing was then resumed from the global-routed
database with the flow's step targets (``do-5_2_route``): a first resumption was killed by the
out-of-memory killer at 10.6 GB in its second iteration while a CI run shared the machine; a
second, with 8 threads, ended its first iteration after 25 min 59 s (1 h 19 min of CPU, peak
10.6 GB) with 9,690 violations, 140,198 um of wire and 321,863 vias, and was stopped in its
second iteration to leave the machine to a CI run. No routed database of the partition exists.



Netlist smoke test
~~~~~~~~~~~~~~~~~~

``pnr-smoke`` (``dv/tb/netlist/run_netlist_smoke.sh``, per partition ``pnr-smoke-<p>``)
simulates each routed partition against its RTL with the same stimulus (architecture,
"Physical design"): the RTL of the partition's top module in Verilator, the routed netlist
(``6_final.v``) in Icarus Verilog on the platform's standard-cell models (read from the flow's
platform folder, never committed) with the routed design's delays (``6_final_WC.sdf`` and
``6_final_BC.sdf`` of the sign-off step; the maximum delays at WC, the minimum at BC), and
compares the outputs cycle by cycle. ``dv/tb/netlist/ori_smoke_gen.py`` generates the bench
from the netlist's ports and the partition's settings (``syn/pnr/<p>/smoke.sh``: clocks,
resets, held test inputs, straps as ``ori_noc`` ties them, masks of random inputs) and the
stimulus: each input takes a new random value with probability 1/4 per cycle of its clock,
30 % of the NoC period after the edge; outputs are sampled 10 % of the NoC period before the
next edge. Slower clocks run at a multiple of the NoC period, half a period apart from it, so
that a crossing samples on the same edge in both simulations. Clock gates operate: their
enables are state and inputs like any other, and the gated clocks run through the netlist's
gate cells with their delays. A bit differs when the netlist's bit is 0 or 1 and not the
RTL's; the netlist's X bits (registers without reset, before their first load) are counted,
not compared. The test fails on a difference, on a missing file, tool, setting or SDF, on any
message of the SDF annotator, or when the netlist's outputs have no known or no toggling bit.

What the simulator needs, found while building the test: Icarus Verilog's SDF annotator takes
every ``.`` and ``/`` of an SDF path as a hierarchy separator, escaped or not, and rejects the
negations in ``COND`` expressions, so ``dv/tb/netlist/ori_smoke_names.py`` writes copies of
the netlist and SDF with plain instance names and each conditional delay made unconditional;
the annotator reads delays in the time unit of the cell's module and ignores the SDF's
``TIMESCALE`` (a 58 ps buffer delay became 58 ns in a probe), so the copied cell models run at
1 ps / 1 ps; ``-ginterconnect`` applies the wire delays. Icarus Verilog does not evaluate the
models' timing checks (``$setuphold``, ``$width``), so a setup or hold violation shows only
where it changes a sampled value, and the TIMINGCHECK entries are left out of the copy.

``pnr-smoke-plant`` checks the test itself: ``dv/tb/netlist/ori_smoke_plant.py`` writes a copy
of a routed netlist under ``build/pnr/smoke_plant`` with one deliberate test bug (the table of
deliberate test bugs is in the script; today one: the buffer that drives the lowest bit of the
first output port that a buffer drives becomes an inverter), and the target passes only when
the smoke test fails on that copy with a difference. The product's netlist is not changed.

Not yet laid out
~~~~~~~~~~~~~~~~

* The top level: ``pnr-top`` fails. The flow's BLOCKS mechanism names each partition's macro
  after its top module, and the hub instantiates ``ori_noc_router_node``, ``ori_noc_ni``,
  ``ori_axi_cdc`` and ``ori_noc_cfg`` with their shape parameters, while the partitions' top
  modules are the bindings of ``syn/pnr`` (one module name for all seven router shapes, one
  for the four NI kinds). The top's synthesis would have to map each instance to the
  partition of its shape; that mapping is not built.
* Detailed routing of the router nodes and NIs (above 15,000 cells) was not run on the shared
  machine; their layouts are not signed off, and ``pnr-smoke`` has no routed netlist of them.
* Timing across partition boundaries (the 30 % / 70 % budget), the whole-hub smoke test
  through the C driver, KLayout DRC and LVS of the layouts: not run.

CI run time
-----------

``.ci/run`` runs lint, test, elab and formal as four makes side by side and prints each one's
wall time, CPU time (user and system of it and every process it waited for) and status. The
figures of the latest runs and the attempts to shorten them are in the known-issues list
("Verification gaps", CI time). Two findings from those attempts: Verilator 5.052 generates
code per instance even for one module body shared by all routers or all endpoints (the
strap-input restructuring was measured and not kept), and the top-level tests spend most of
their time in the simulator's evaluation at the distinct edges of the endpoint clocks, whose
phases are random per endpoint.

Compiler and file grouping (``dv/run_test.sh``; with coverage, as ``.ci/run`` builds; the
machine under a load average of 15 to 48 on 8 cores with little free memory, so the system
time of the whole builds is inflated by page faults, and the per-file figures, compiled one
after the other under the same load, are the ones to compare):

* Largest generated file of the edge top-level build (2.7 MB, per-cycle code): GCC 12 at
  ``-O1`` 56.7 CPU-s, at ``-O0`` 41.8; Clang 14 at ``-O1`` 22.0, at ``-O0`` 7.6. The largest
  run-once file of the edge network bench (10.8 MB, ``-O0``): GCC 35.5, Clang 15.9.
* Every tenth generated file of the edge network bench (``network_traffic_edge_xy``, 202
  files, 142 MB) by size: Clang 82.8 CPU-s, GCC 102.0. The files under 200 kB (94 of the
  202) cost Clang about 2 CPU-s each and GCC about 1, mostly reading the precompiled header;
  ``--output-groups 16`` concatenates them.
* Sensor-hub top-level build (``top_hub``, 947 files with ``dv/sim/verilator_sim.vlt``),
  grouped, seven of its group files: Clang 164.5 CPU-s, GCC 148.3. The group of the
  top-level environment's test classes (their tasks are coroutines) took Clang 94.5 and GCC
  54.5; the other six Clang 70.0 and GCC 93.8. The whole build with Clang: 666 CPU-s (562
  user, 104 system; Verilator 56), ``top_hub`` then ran in 20.4 CPU-s and passed.
* Edge top-level build (``top_random_edge``) with Clang, grouped: 1,022 CPU-s (992 user, 30
  system), of which Verilator about 141 (measured in a separate run); ``top_random_edge``
  then ran in 83.3 CPU-s and passed. Not rebuilt with GCC under the same load; the last CI
  run's edge top-level builds took 1,000 to 1,200 CPU-s each with GCC, so the gain on the
  whole build is small, far below the ratio of its largest files.
* MI bench (``mi_random_edge``) with Clang: build 221 CPU-s, run 1.3, passed (not compared
  with GCC).
* Sensor-hub network bench (``network_traffic_hub``): GCC, ungrouped, without the
  control file: 323 CPU-s of C++ (Verilator 30); Clang, grouped into 8, with the control
  file: 238 (Verilator 28). The simulation took 5.6 and 5.8 CPU-s.
* Edge network bench simulation (``network_traffic_edge_xy``): 119 CPU-s built with GCC,
  123 with Clang; with everything at ``-O0`` (GCC) it had not ended after 1,800 s of wall time
  and 351 CPU-s, so the per-cycle code stays at ``-O1``. Its C++ build with everything at
  ``-O0``: 434 CPU-s, against 678 with the run-once code only.
* ``--x-assign fast`` instead of ``unique``: 141 instead of 142 MB of C++ for the edge network
  bench; not kept.

The measurements below are earlier ones, kept for the reasoning they record.

Measured on this machine (8 cores shared with other work; load average between 25 and 37
during most measurements, so wall times are inflated several times and CPU times are the
figures to compare), ``JOBS=4``, ``VERILATOR_JOBS=2``:

* ``make lint`` before the changes, Verilator part (three configurations one after another):
  186 s wall, 185 CPU-s; slang, the format check and the register check did not run (the
  package then failed slang). After: the format check of 279 files takes 14 s wall, 8 CPU-s
  in parallel.
* The generated C++ of an edge-network bench (``network_traffic_edge_xy``) is 90 MB in 85
  files: 38.5 MB of run-once code, 50 MB of per-cycle code and 5.5 MB of headers, from 1,492
  inlined module instances, 4,185 concurrent assertions and 36,166 unrolled loop iterations;
  single functions reach 26,000 lines. The size follows from flattening: 16 routers with 64
  input ports of three six-entry 97-bit VC buffers each, all different modules when the router index
  and the present ports are parameters (as at these measurements; the router index is now a strap
  input, the present ports still a parameter). Verilator's hierarchical verilation of ``ori_router``
  stops with an internal error on the type parameters, and ``-fno-inline`` leaves 70 MB, because the
  generated code is per instance either way.
* C++ build of that bench, same generated sources, ``make -j2``: 790 CPU-s with everything at
  ``-O1`` (before); 595 CPU-s with the run-once code at ``-O0``; 541 CPU-s (-32 %) with
  ``--output-split-cfuncs 3000`` as well (now). Verilation itself is about 61 CPU-s in both. Its
  simulation (run side by side): 77, 80 and 85 CPU-s.
* ``make elab`` (three configurations, with the macro black boxes): about 97 CPU-s per
  configuration.
* Whole ``make test``, ``make formal`` and the CI total: not measured; a run of the suite before
  the changes was stopped after 81 minutes with 27 of 88 tests done, and the run after them was
  stopped before it finished.

The changes: run-once code at ``-O0`` and split model functions (``dv/run_test.sh``); tests
ordered so that each distinct simulator is built once, heaviest first, with the tests that
reuse it after all first builds, so that no job slot waits on another slot's build
(``make test``); lint, slang and elab per configuration as separate targets and the format
check in parallel; ``.ci/run`` runs ``make -j 4 --output-sync=target lint test elab formal``.
No test or check was dropped.
