Clock-domain crossing
=====================

The clock crossing is the team's own specification; the reference documents have none. Every
crossing goes through the common cells below; no other signal crosses a clock domain.

Domains: ``clk_noc`` (500 MHz: network, NIs, register block), one ``clk_ep[i]`` per interface
(400 MHz, asynchronous to each other and to ``clk_noc``), ``clk_cfg`` (100 MHz, APB4).

ori_cdc_fifo
------------

Asynchronous FIFO with gray-coded pointers (``rtl/cdc``).

.. code-block:: systemverilog

   module ori_cdc_fifo #(
     parameter int unsigned Depth  = 8,          // power of two, at least 8
     parameter type         data_t = logic [7:0]
   ) (
     // Write side
     input  logic  wr_clk_i,
     input  logic  wr_rst_ni,
     input  logic  wr_valid_i,
     output logic  wr_ready_o,     // not full
     input  data_t wr_data_i,
     // Read side
     input  logic  rd_clk_i,
     input  logic  rd_rst_ni,
     output logic  rd_valid_o,     // not empty
     input  logic  rd_ready_i,
     output data_t rd_data_o
   );

* Storage in flops (``Depth`` entries), written in the write domain, read through a multiplexer
  addressed by the read pointer.
* Pointers have ``log2(Depth) + 1`` bits, binary and gray registered in their own domain; the
  gray pointer crosses through ``ori_sync`` (two flops per bit, ``ori_tech_sync``). Full: the
  synchronized read pointer equals the write pointer with its two top bits inverted; empty:
  the synchronized write pointer equals the read pointer.
* Throughput: one entry per cycle of the slower side when neither side stalls. Latency from a
  write to ``rd_valid_o``: the pointer register, two synchronizer flops and the read-side
  compare, 3 to 4 read-clock cycles.
* Resets: each side is reset by its own active-low asynchronous reset. A reset of one side
  must be accompanied by a reset of the other (``ori_axi_cdc`` does this); a one-sided reset
  is not supported and is asserted against.
* Assertions: no write when full, no read when empty, gray pointers change by one bit per
  clock.

ori_axi_cdc
-----------

.. code-block:: systemverilog

   module ori_axi_cdc #(
     parameter ori_pkg::cfg_t Cfg         = ori_cfg_pkg::EdgeCfg,
     parameter bit            EpIsManager = 1'b1,  // 1: MI, 0: SI
     parameter bit            Lite        = 1'b0,  // AXI4-Lite endpoint: every W beat ends a burst
     parameter type           aw_chan_t   = logic,  // `ORI_TYPEDEF_AXI channel types
     parameter type           w_chan_t    = logic,
     parameter type           b_chan_t    = logic,
     parameter type           ar_chan_t   = logic,
     parameter type           r_chan_t    = logic,
     parameter type           axi_req_t   = logic,  // `ORI_TYPEDEF_AXI bundles
     parameter type           axi_rsp_t   = logic
   ) (
     // Endpoint clock domain
     input  logic     ep_clk_i,
     input  logic     ep_rst_ni,      // endpoint reset, asynchronous
     // NoC clock domain
     input  logic     noc_clk_i,
     input  logic     noc_rst_ni,     // NoC reset, asynchronous
     // Test
     input  logic     scan_mode_i,    // 1: the reset synchronizers pass the pin resets
     // Quiesce: endpoint side (endpoint clock)
     input  logic     ep_qreq_i,      // qreq pin
     output logic     ep_qack_o,      // qack pin
     // Quiesce: NoC side (NoC clock)
     input  logic     noc_qreq_i,     // QUIESCE_REQ register bit
     output logic     noc_qreq_o,     // to the NI's quiesce_req_i
     input  logic     noc_qack_i,     // from the NI's quiesce_ack_o
     // Manager side: the endpoint when EpIsManager = 1, else the SI (NoC clock)
     input  axi_req_t axi_mgr_req_i,
     output axi_rsp_t axi_mgr_rsp_o,
     // Subordinate side: the MI (NoC clock) when EpIsManager = 1, else the endpoint
     output axi_req_t axi_sub_req_o,
     input  axi_rsp_t axi_sub_rsp_i
   );

``EpIsManager`` only chooses which clock and reset drive each side; the AXI ports are named by
role because a port's direction cannot depend on a parameter. At an MI (``EpIsManager = 1``)
the endpoint's AXI manager drives ``axi_mgr_req_i`` in ``ep_clk_i`` and the MI takes
``axi_sub_req_o`` in ``noc_clk_i``. At an SI (``EpIsManager = 0``) the SI drives
``axi_mgr_req_i`` in ``noc_clk_i`` and the endpoint's AXI subordinate takes ``axi_sub_req_o``
in ``ep_clk_i``.

The five AXI channels of one interface, each through an ``ori_cdc_fifo``: AW, W and AR from the
manager side to the subordinate side, B and R back, each ``Cfg.cdc_depth`` deep (8 on both
shipped configurations). The crossing holds no whole burst: the burst-deep buffers of each
direction are the network interface's store-and-forward buffers in the NoC domain, two bursts
each (the MI's W buffer, the SI's R buffer; architecture, sections 3 and 6), so that no burst is
buffered twice. Eight entries cover the FIFO's pointer loop (``ori_cdc_fifo`` below), so each
channel still passes one beat per cycle of the slower clock.

Reset: the interface's endpoint reset and the NoC reset are each synchronized into both domains
(``ori_rst_sync``); each side of the FIFOs is reset when either reset is asserted, asserted
asynchronously and released synchronously in its own domain. A reset of one side therefore
empties both sides of that interface's FIFOs, and the rest of the fabric keeps running.
Traffic is fenced first by quiesce (architecture, section 9).

Quiesce (four-phase, levels). The request is ``ep_qreq_i`` (endpoint clock) or ``noc_qreq_i``
(NoC clock), either of which starts it; the acknowledge goes to ``ep_qack_o`` (endpoint clock)
and, from the network interface, is read by the register block directly.

* Manager-side crossing (``EpIsManager = 1``, an MI). The fence sits on the endpoint side: while
  the combined request is high, AWREADY and ARREADY are held low, and a W beat is accepted only
  while an AW already accepted still lacks its W burst (the count of AW handshakes minus WLAST
  handshakes is positive), so that no W beat can be left in the MI's W buffer without its AW
  across an endpoint reset. An AW whose W burst the crossing had already accepted before the
  fence (a manager that sends W first) is still accepted, for the same reason; AWREADY is low for
  every other AW. ``noc_qreq_o`` rises only once the fence is in effect and every request
  accepted before it is visible at the NoC side (the FIFO outputs toward the MI valid). The
  acknowledge from the MI (``noc_qack_i``) reaches ``ep_qack_o`` only once the R and B FIFOs are
  empty at the endpoint side, so that nothing of this interface is left in the crossing. When
  the request falls the fence lifts, ``noc_qreq_o`` falls, and ``ep_qack_o`` follows the MI's
  acknowledge down.
* Subordinate-side crossing (``EpIsManager = 0``, an SI). The request and acknowledge pass
  through synchronizers: ``noc_qreq_o`` is ``noc_qreq_i`` or the synchronized ``ep_qreq_i``;
  ``ep_qack_o`` is the synchronized ``noc_qack_i``. The SI fences its own side (subordinate
  interface document).
* While acknowledged the endpoint may be reset: the crossing's FIFOs are empty, so the reset of
  both their sides loses nothing. During the endpoint reset the endpoint-side fence register
  holds its reset value (fenced), so ``noc_qreq_o`` stays high and the MI stays acknowledged
  until the endpoint is out of reset and the request is dropped. The same holds after every
  reset: ``noc_qreq_o`` is high until the unfenced state of the endpoint side has crossed (a few
  NoC cycles after the later reset release), and the MI may raise its acknowledge meanwhile.

ori_apb_cdc
-----------

.. code-block:: systemverilog

   module ori_apb_cdc #(
     parameter int unsigned AddrW     = 32,
     parameter int unsigned DataW     = 32,     // 8, 16 or 32
     parameter type         apb_req_t = logic,  // `ORI_TYPEDEF_APB(prefix, AddrW, DataW)
     parameter type         apb_rsp_t = logic
   ) (
     // Configuration clock domain: APB4 subordinate port
     input  logic     cfg_clk_i,
     input  logic     cfg_rst_ni,     // synchronized in clk_cfg
     input  apb_req_t apb_cfg_req_i,
     output apb_rsp_t apb_cfg_rsp_o,
     // NoC clock domain: APB4 manager port toward the register block
     input  logic     noc_clk_i,
     input  logic     noc_rst_ni,     // synchronized in clk_noc
     output apb_req_t apb_noc_req_o,
     input  apb_rsp_t apb_noc_rsp_i
   );

``rtl/include/ori_apb_typedef.svh`` declares the bundles: ```ORI_TYPEDEF_APB(prefix, AddrW,
DataW)`` gives ``prefix_req_t`` {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} and
``prefix_rsp_t`` {pready, prdata, pslverr}.

Carries one APB4 transfer at a time from ``clk_cfg`` to ``clk_noc`` and its response back:
a four-phase request/acknowledge handshake (request level toggles through ``ori_sync``, the
transfer's address, data, strobe, protection and direction held stable in the source domain
while the request is up), then ``pready`` with ``prdata`` and ``pslverr``.

ori_rst_sync
------------

Asynchronous assert, synchronous de-assert through two flops; in scan mode (``scan_mode_i``)
the pin reset passes directly.

Microarchitecture
-----------------

This section describes the RTL in ``rtl/cdc`` (file list ``rtl/cdc/cdc.f``; it needs
``rtl/common`` for ``ori_sync`` and ``ori_rst_sync`` and ``rtl/tech`` for ``ori_tech_sync``). It
adds no behaviour to the specification above. Cycle counts below follow from the register
stages of the RTL; they assume each synchronizer's first flop resolves to the new value at the
first edge after the change, and give one more edge of the receiving clock where it resolves
late.

ori_cdc_fifo: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Write domain registers: ``wr_bin_q``, ``wr_gray_q`` (``log2(Depth) + 1`` bits) and
  ``wr_full_q``. ``wr_gray_q`` is loaded with the gray code of the next binary pointer, so the
  crossing bits come straight from flops, with no logic between them and the synchronizers.
  ``wr_full_q`` is registered from the next write pointer and the synchronized read pointer
  (equal except for the two top bits, inverted) and resets to 1: ``wr_ready_o`` is low during
  the write side's reset and rises at the first write-clock edge after it.
* Read domain registers: ``rd_bin_q``, ``rd_gray_q`` and ``rd_valid_q``, registered from the
  next read pointer and the synchronized write pointer (different means not empty); resets to
  0. ``rd_valid_o`` falls only after a read (asserted, ``RdValidHeld``).
* Storage: ``Depth`` entries of ``data_t`` in flops without reset, written at
  ``wr_bin_q[log2(Depth)-1:0]``. ``rd_data_o`` is a ``Depth``-to-1 multiplexer addressed by
  ``rd_bin_q``; an entry is selected only after its write pointer has crossed, so the
  multiplexer inputs it selects have been stable for at least two read-clock edges.
* Both flags are conservative: each compares against a synchronized copy that lags the other
  side's pointer, so the FIFO may report full or empty a few cycles late, never wrongly.
* Latency. Write clock: a write updates ``wr_gray_q`` at its edge. Read clock: the two
  synchronizer flops capture it at the first and second read edges after it, and ``rd_valid_q``
  rises at the third (the fourth if the first flop resolves late). Back: a read updates
  ``rd_gray_q``; the freed entry is seen by ``wr_full_q`` at the third write-clock edge after
  the read (fourth if late), and the next write can be taken at the edge after that.
* Full throughput. Take the slower clock period ``Ts``. An entry's slot goes round a loop: the
  write, the first edge of the read clock after it (less than one read period), two
  synchronizer edges and the ``rd_valid_q`` edge, the read, the first write edge after it (less
  than one write period), two synchronizer edges and the ``wr_full_q`` edge, and the next write
  into the slot. That is less than four read periods plus four write periods, at most
  ``8 * Ts``; with equal clocks the two waits for the first edge add up to one period and the
  loop is ``7 * Ts``. ``Depth >= 8`` entries therefore cover the loop, and the slower side never
  waits for the faster one: one entry per slower-side cycle. A late-resolving synchronizer flop
  lengthens one loop by one period of its clock and can cost the slower side at most one cycle
  for that occurrence.
* Reset sequence. Both resets assert together (asynchronously); every pointer, flag and
  synchronizer flop of that side clears at once, so the FIFO is empty on both sides and the
  write side not ready. Each side then leaves reset on an edge of its own clock, in either
  order: a write side released first fills at most ``Depth`` entries against the reset
  synchronized read pointer (zero), which the read side, once released, sees and reads
  normally. A read side released first sees an empty FIFO until the first write has crossed.
* One-sided reset. The reset of one side alone leaves the other side's pointer and its
  synchronized copy of the reset side's pointer stale: the FIFO would lose or repeat entries.
  It is not supported: ``NoOneSidedRdReset`` and ``NoOneSidedWrReset`` fail if the other
  side's reset falls while this side is out of reset at a clock edge of this side, i.e. the two
  resets must assert before the next edge of either clock. ``ori_axi_cdc`` meets this by
  construction.
* Assertions: ``NoWriteWhenFull`` and ``NoReadWhenEmpty`` recompute occupancy in binary from
  the synchronized gray pointers (independently of the gray compares) at each write and read;
  ``WrLevelInRange`` and ``RdLevelInRange`` bound it by ``Depth``; ``WrGrayOneBit`` and
  ``RdGrayOneBit`` check that a crossing pointer changes by at most one bit per clock of its
  domain; ``WrGrayMatchesBin`` and ``RdGrayMatchesBin`` tie the gray and binary registers;
  ``RdValidHeld``; the two one-sided reset checks; known values on ``wr_ready_o`` and
  ``rd_valid_o``. Elaboration checks: ``Depth >= 8`` and a power of two.

ori_axi_cdc: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Five ``ori_cdc_fifo`` instances of ``Cfg.cdc_depth`` entries: ``u_aw_fifo``, ``u_w_fifo`` and
  ``u_ar_fifo`` written on the manager side; ``u_b_fifo`` and ``u_r_fifo`` written on the
  subordinate side. Each channel's valid, ready and payload map one to one onto a FIFO's write
  or read port; the only logic added is the quiesce gate of AWREADY, WREADY and ARREADY of a
  manager-side crossing (below), an AND of registers. So each AXI output is a FIFO register or an
  AND of registers (valid, ready) or the FIFO's read multiplexer (payload), and no valid depends
  on a ready.
* ``EpIsManager`` selects, in a generate branch of plain wiring, which of ``ep_clk_i`` /
  ``noc_clk_i`` and of the two side resets drives the manager side and the subordinate side.
* Reset synchronizers: four ``ori_rst_sync`` instances, ``u_ep_rst_in_ep``,
  ``u_noc_rst_in_ep`` (clocked by ``ep_clk_i``), ``u_ep_rst_in_noc`` and ``u_noc_rst_in_noc``
  (clocked by ``noc_clk_i``). The endpoint-side reset is the AND of the first two, the NoC-side
  reset the AND of the last two. Each input to the AND asserts asynchronously with its pin and
  releases on an edge of the same clock, so the side reset does too, without a glitch on
  release. In scan mode every synchronizer passes its pin reset, and both side resets are
  ``ep_rst_ni && noc_rst_ni``, driven by the test controller.
* Reset sequence. Either pin reset falling clears both sides of all five FIFOs at once
  (``EpSideResetWithPins``, ``NocSideResetWithPins``). After the later of the two pin resets
  rises, each side reset rises at the second edge of its own clock, and the FIFO write sides
  become ready at the third.
* One-sided reset of the interface (endpoint reset with the NoC running, or the reverse):
  both sides of this interface's FIFOs are reset, so nothing stale is left inside the crossing,
  and the rest of the fabric keeps running. The network interface is not reset by it: during
  the reset it sees every FIFO output valid low and every FIFO ready low, so it holds what it
  was sending; after the reset the FIFOs are empty. Entries that were inside the FIFOs when the
  reset asserted are lost, and a valid that was high toward the NoC side falls without a
  handshake. Quiesce (architecture, section 9) is therefore required before an endpoint reset:
  it leaves nothing outstanding, so no entry is in the FIFOs and no response can arrive.
* Per-channel latency and throughput are those of ``ori_cdc_fifo``: valid at the receiving side
  three (four) receiving-clock edges after the handshake; one beat per cycle of the slower
  clock, which is the endpoint clock (400 MHz) for both directions at both interface kinds.

ori_apb_cdc: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Configuration domain: state register ``cfg_state_q`` (``CfgIdle``, ``CfgReq``, ``CfgDone``,
  ``CfgAckWait``), the request flop ``req_q`` (its own register, so the crossing bit cannot
  glitch as a state decode could), the transfer register ``cfg_xfer_q`` {pwrite, paddr, pwdata,
  pstrb, pprot} and the response register ``cfg_result_q`` {prdata, pslverr}. In ``CfgIdle``
  with ``psel`` and the synchronized ack low, the transfer is loaded and ``req_q`` rises. In
  ``CfgReq`` the synchronized ack high loads the response from the NoC side and ends the state;
  ``CfgDone`` drives ``pready`` (``pslverr`` only with it) for one cycle with ``req_q`` low;
  ``CfgAckWait`` waits for the synchronized ack to fall.
* NoC domain: ``noc_state_q`` (``NocIdle``, ``NocSetup``, ``NocAccess``, ``NocAck``), the
  acknowledge flop ``ack_q``, ``abort_q`` and the registers ``noc_xfer_q`` and
  ``noc_result_q``. The synchronized req high in ``NocIdle`` copies ``cfg_xfer_q`` into
  ``noc_xfer_q``; ``NocSetup`` and ``NocAccess`` are the APB4 setup and access phases (``psel``
  and ``penable`` decoded from the state, address and data from ``noc_xfer_q``), so the register
  block's decode starts from NoC-domain flops. ``pready`` in ``NocAccess`` loads
  ``noc_result_q`` and enters ``NocAck`` (``ack_q`` high) until the synchronized req falls.
* Stability. ``cfg_xfer_q`` changes only in ``CfgIdle`` and is copied by the NoC side at least
  two NoC edges after it was loaded (req's synchronizer); ``noc_result_q`` changes only at a
  completion and is copied at least two configuration edges after it was loaded (ack's
  synchronizer); neither changes until the other side has answered through the handshake.
* Latency, zero-wait register block, 100 MHz configuration clock against the 500 MHz NoC clock:
  configuration cycle 1 is the setup phase (capture, req rises); the NoC side sees req two to
  three NoC edges later and completes setup and access in two more, ack rises with the third;
  the configuration side sees ack two edges after it and raises ``pready`` at the next. That is
  6 to 8 configuration cycles from setup to the ``pready`` cycle. The next transfer is taken
  when the synchronized ack is low again, about three configuration cycles after ``pready``.
  Throughput is one transfer at a time, as specified; configuration accesses have no throughput
  target.
* Reset sequence: ``cfg_rst_ni`` and ``noc_rst_ni`` are the synchronized resets of their
  domains. Control state (states, ``req_q``, ``ack_q``, ``abort_q``) is reset; the transfer and
  response registers are datapath registers without reset, used only after a handshake has
  loaded them.
* Configuration-side reset during a transfer: ``req_q`` falls. A NoC side in ``NocSetup`` or
  ``NocAccess`` sets ``abort_q``, completes the bus transfer (APB4 has no abort) and returns
  to ``NocIdle`` without an ack, so a later request is never answered with this transfer's
  response. If the NoC side was in ``NocAck``, its ack falls normally; the configuration side
  takes no new transfer until it has. This relies on req staying low for longer than one NoC
  period, which the reset plus one configuration cycle guarantees at the specified clocks.
* NoC-side reset during a transfer: ``ack_q`` falls and the NoC state returns to ``NocIdle``.
  The configuration side, still in ``CfgReq``, keeps req high, and the NoC side runs the
  transfer again after its reset, from the held ``cfg_xfer_q``. A write interrupted by a NoC
  reset is therefore performed after the reset; the register block itself was reset with it.
* Assertions: ``CfgSetupThenAccess`` and ``CfgReqStable`` (```ORI_ASSUME``: the APB4 manager
  holds psel and the transfer stable from setup to completion); ``CfgPreadyInAccess`` (pready
  only in an access phase, for the transfer that was captured); ``CfgXferHeldWhileReq`` (the
  crossing transfer register is stable while req is high); ``ReqRisesWithAckLow`` and
  ``AckRisesWithReqHigh`` (four-phase order); ``NocSetupThenAccess`` and ``NocReqStable``
  (APB4 manager rules on the NoC port); known values on both ``pready`` and ``psel`` outputs.
  Elaboration checks: ``DataW`` 8, 16 or 32, ``AddrW`` 1 to 32, and the bundle widths.

ori_axi_cdc: quiesce implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* Endpoint domain (manager-side crossing): ``noc_qreq_i`` through ``ori_sync`` into the endpoint
  clock, ORed with ``ep_qreq_i`` and registered as ``fence_q`` (reset value 1, so that the side
  is fenced during its reset). ``wbal_q``, a signed count of AW handshakes minus WLAST
  handshakes (every W handshake with ``Lite = 1``), reset 0. The gates are functions of these
  registers and the FIFO ready registers: ``aw_ready = fifo_ready && (!fence_q || wbal_q < 0)``,
  ``w_ready = fifo_ready && (!fence_q || wbal_q > 0)``, ``ar_ready = fifo_ready && !fence_q``;
  each FIFO's write valid is the AXI valid ANDed with the same gate, so a handshake and a FIFO
  write are the same event. ``fenced_q``, registered from ``fence_q``, is the crossing bit.
* NoC domain: ``fenced_q`` through ``ori_sync``, then two more registers before ``noc_qreq_o``.
  Ordering: a request accepted at endpoint edge ``e`` updates its FIFO's write pointer at ``e``;
  ``fence_q`` takes effect at ``e`` at the earliest, and ``fenced_q`` rises at ``e + 1`` or later.
  The pointer reaches the FIFO's read-side valid register three (four) NoC edges after its
  change; ``fenced_q`` reaches the end of the synchronizer two (three) NoC edges after its
  change, and the two extra registers add two more, so ``noc_qreq_o`` rises at least one NoC
  edge after every request accepted before the fence is valid at the MI, also with a late
  resolving synchronizer on either path.
* Acknowledge: ``noc_qack_i`` through ``ori_sync`` into the endpoint clock and two more registers;
  ``ep_qack_o`` is a set/clear register: it rises when that delayed acknowledge is high, the
  fence holds in this and the next cycle and no R or B FIFO output is valid at the endpoint side;
  it falls only once the fence has lifted and the delayed acknowledge has fallen, so it follows
  the MI's acknowledge down and a new request never meets the stale acknowledge of the previous
  one (the endpoint keeps the four-phase order: it raises a new request only after ``ep_qack_o``
  has fallen). The MI raises its acknowledge only after its last B or R write into the
  crossing, so the two extra registers cover the FIFO's pointer latency in the same way as
  above, and an empty FIFO seen then stays empty.
* Resets: the endpoint-domain quiesce registers use the endpoint-side reset; the NoC-domain
  registers the NoC-side reset. Synchronizers only through ``ori_sync``. The synchronizer of
  ``noc_qreq_i`` into the endpoint clock resets to 1, so a QUIESCE_REQ bit held across an
  endpoint reset keeps the fence closed while the synchronizer refills (without a request the
  synchronizer's output falls at the second endpoint edge after the side reset's release and
  ``fence_q`` at the third, which is the fifth edge after the later pin reset rises; AWREADY and
  ARREADY are high from then on while the FIFOs have room); likewise, at a subordinate-side crossing,
  the synchronizer of ``ep_qreq_i`` into the NoC clock resets to 1, so a pin request held across
  the endpoint reset (which also resets the crossing's NoC side) keeps the SI quiesced.
* Subordinate-side crossing: ``ep_qreq_i`` through ``ori_sync`` into the NoC clock, ORed with
  ``noc_qreq_i`` (``noc_qreq_o``, combinational from a flop and the register bit), and
  ``noc_qack_i`` through ``ori_sync`` into the endpoint clock (``ep_qack_o``). No fence: the AXI
  channels are wired as without quiesce.
* Assertions: the fence holds (no AW or AR handshake into a FIFO while fenced, except an AW with
  ``wbal_q < 0``; no W handshake while fenced with ``wbal_q <= 0``); ``wbal_q`` (8 bits, signed,
  saturating at +-127; behind an MI it stays far inside, since the FIFOs and the MI's queues
  bound either lead) is not saturated while fenced; ``ep_qack_o`` only with the request up
  (``fence_q``).

Synchronizer cells at each crossing
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

============================  ====================  ============================================
Crossing                      Direction             Cell
============================  ====================  ============================================
FIFO write pointer (gray)     write to read domain  one ``ori_sync`` per bit (two
                                                    ``ori_tech_sync`` flops), read-side reset
FIFO read pointer (gray)      read to write domain  one ``ori_sync`` per bit, write-side reset
FIFO storage                  write to read domain  none: held stable, selected only after the
                                                    pointer has crossed
Endpoint reset                into both domains     ``ori_rst_sync`` (two flops) per domain
NoC reset                     into both domains     ``ori_rst_sync`` per domain
Quiesce fence ``fenced_q``    clk_ep to clk_noc     ``ori_sync`` (manager-side crossing)
Quiesce register request      clk_noc to clk_ep     ``ori_sync`` (manager-side crossing)
Quiesce pin request           clk_ep to clk_noc     ``ori_sync`` (subordinate-side crossing)
Quiesce acknowledge           clk_noc to clk_ep     ``ori_sync``
APB request ``req_q``         clk_cfg to clk_noc    ``ori_sync``
APB acknowledge ``ack_q``     clk_noc to clk_cfg    ``ori_sync``
APB transfer ``cfg_xfer_q``   clk_cfg to clk_noc    none: held while req is high, copied into
                                                    ``noc_xfer_q``
APB response                  clk_noc to clk_cfg    none: ``noc_result_q`` held while ack is
                                                    high, copied into ``cfg_result_q``
============================  ====================  ============================================

Timing constraints for these crossings (for the SDC): the input of the first flop of every
``ori_tech_sync`` is an asynchronous crossing; the bits of one gray pointer need a maximum delay
(``set_max_delay -datapath_only``) of at most one period of the faster of the two clocks, so
that they cannot arrive out of order; the paths from the FIFO storage flops through the read
multiplexer, and from ``cfg_xfer_q`` and ``noc_result_q`` to their copies, need a maximum delay
below two periods of the receiving clock, so that the data settle before the synchronized
pointer or handshake bit that releases them.
