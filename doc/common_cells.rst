Common cells and technology wrappers
====================================

``rtl/common`` holds the generic cells every unit uses; ``rtl/tech`` holds the wrappers that a
technology maps (RAMs, clock gate, synchronizer), each with a behavioural model. All cells have
an active-low asynchronous reset ``rst_ni`` where they hold control state, and carry concurrent
assertions on their handshakes, pointers and one-hot selects.

The port lists below are the interface that other units instantiate.

ori_fifo
--------
Synchronous FIFO in flops, ``Depth >= 1`` entries of ``data_t``.

.. code-block:: systemverilog

   module ori_fifo #(
     parameter int unsigned Depth = 4,
     parameter type data_t = logic [7:0]
   ) (
     input  logic                    clk_i,
     input  logic                    rst_ni,
     input  logic                    clr_i,       // synchronous flush
     input  logic                    wr_valid_i,
     output logic                    wr_ready_o,  // not full
     input  data_t                   wr_data_i,
     output logic                    rd_valid_o,  // not empty
     input  logic                    rd_ready_i,
     output data_t                   rd_data_o,   // entry at the read pointer
     output logic [$clog2(Depth+1)-1:0] level_o
   );

Write and read in the same cycle are allowed whenever ``wr_ready_o`` and ``rd_valid_o`` are both
high. ``wr_ready_o`` is low when full, also in a cycle with a read: a full FIFO takes its next
write in the cycle after the read (no path from ``rd_ready_i`` to ``wr_ready_o``). An empty FIFO
has no fall-through: the written entry is readable the next cycle. Latency one cycle.

ori_rr_arb
----------
Round-robin arbiter with priority levels. Among requesters of the highest requested level,
grants the first at or after the pointer. The pointer moves to one past the granted index when
``update_i`` is high (the grant was used); otherwise it holds.

.. code-block:: systemverilog

   module ori_rr_arb #(
     parameter int unsigned NumReq = 4,
     parameter int unsigned NumLevels = 1    // priority levels, 1 = plain round robin
   ) (
     input  logic                                   clk_i,
     input  logic                                   rst_ni,
     input  logic [NumReq-1:0]                      req_i,
     input  logic [NumReq-1:0][$clog2(NumLevels+1)-1:0] prio_i,  // higher wins
     input  logic                                   update_i,
     output logic [NumReq-1:0]                      gnt_o,     // one-hot or zero
     output logic [$clog2(NumReq > 1 ? NumReq : 2)-1:0] gnt_idx_o,
     output logic                                   gnt_valid_o
   );

``gnt_o`` is combinational from ``req_i``, ``prio_i`` and the pointer register. Assertions: grant
one-hot0, grant only to a requester, some grant when any request.

ori_secded_enc / ori_secded_dec
-------------------------------
The code of the flit document ("SECDED code"). ``ChkW = ori_pkg::secded_chk_w(DataW)``.
Combinational.

.. code-block:: systemverilog

   module ori_secded_enc #(parameter int unsigned DataW = 64) (
     input  logic [DataW-1:0]      data_i,
     output logic [ChkW+DataW-1:0] cw_o          // {chk, data}
   );
   module ori_secded_dec #(parameter int unsigned DataW = 64) (
     input  logic [ChkW+DataW-1:0] cw_i,
     output logic [ChkW+DataW-1:0] cw_o,          // corrected codeword
     output logic [DataW-1:0]      data_o,        // corrected data
     output logic [ChkW-1:0]       syndrome_o,
     output logic                  single_o,      // single-bit error, corrected
     output logic                  double_o       // uncorrectable
   );

ori_parity
----------
``parity_o = ^data_i`` (even parity), ``Width`` bits. Combinational.

ori_byte_parity_gen, ori_byte_parity_chk
----------------------------------------
Odd parity per byte, the AXI5 data and address check (AXI network interface document, "AXI5
poison and data check"): ``chk_o[i] = ~^data_i[8i +: 8]``, one ``ori_parity`` per byte; a last
partial byte is taken with its missing high bits zero. The checker compares ``chk_i`` with the
generated bits: ``fail_o[i]`` per byte, ``any_o`` their OR. Combinational.

.. code-block:: systemverilog

   module ori_byte_parity_gen #(parameter int unsigned Width = 64) (
     input  logic [Width-1:0]         data_i,
     output logic [(Width+7)/8-1:0]   chk_o
   );
   module ori_byte_parity_chk #(parameter int unsigned Width = 64) (
     input  logic [Width-1:0]         data_i,
     input  logic [(Width+7)/8-1:0]   chk_i,
     output logic [(Width+7)/8-1:0]   fail_o,
     output logic                     any_o
   );

ori_credit_counter
------------------
Credit counter of one output VC, ``Depth`` = the receiver's buffer depth.

.. code-block:: systemverilog

   module ori_credit_counter #(parameter int unsigned Depth = 6) (
     input  logic clk_i,
     input  logic rst_ni,
     input  logic consume_i,   // a flit was granted to this VC
     input  logic return_i,    // a credit arrived on the link
     output logic avail_o,     // count > 0 or return_i (zero bubble)
     output logic full_o,      // count == Depth: all credits home
     output logic [$clog2(Depth+1)-1:0] count_o
   );

Resets to ``Depth``. Assertions: no consume without ``avail_o``, never above ``Depth``.

ori_credit_return
-----------------
Credit return register of a receiver with ``NumVc`` VC buffers of ``Depth`` entries each.

.. code-block:: systemverilog

   module ori_credit_return #(
     parameter int unsigned NumVc = 3,
     parameter int unsigned Depth = 6
   ) (
     input  logic             clk_i,
     input  logic             rst_ni,
     input  logic [NumVc-1:0] leave_i,   // a flit left the buffer (or was removed from it)
     input  logic [NumVc-1:0] disc_i,    // an arriving flit was discarded
     output logic [NumVc-1:0] credit_o   // register output, to the link's credit wires
   );

Per VC up to two credits fall due in a cycle. ``credit_o`` is set in the next cycle when any is
due or owed; the second of two is kept in an owed count and sent in a later cycle. No credit is
lost. Assertion: the owed count never exceeds ``Depth``.

ori_onehot_mux
--------------
AND-OR multiplexer with a one-hot0 select.

.. code-block:: systemverilog

   module ori_onehot_mux #(
     parameter int unsigned NumIn = 2,
     parameter type data_t = logic
   ) (
     input  logic                clk_i,    // for the assertion only
     input  logic                rst_ni,   // for the assertion only
     input  logic  [NumIn-1:0]   sel_i,    // one-hot0
     input  data_t [NumIn-1:0]   data_i,
     output data_t               data_o    // OR of the selected inputs; zero when sel_i is zero
   );

Combinational. The one-hot0 check on ``sel_i`` is a concurrent assertion (```ORI_ASSERT_ONEHOT0``),
sampled at the clock edge and disabled in reset; the clock and reset ports serve it only.

ori_link_tx
-----------
Link transmit register of an output port (flit document, "Link").

.. code-block:: systemverilog

   module ori_link_tx #(
     parameter type link_fwd_t = logic
   ) (
     input  logic      clk_i,
     input  logic      rst_ni,
     input  link_fwd_t fwd_i,   // next link word {flit, valid}
     output link_fwd_t fwd_o    // link register: flit and valid are flop outputs
   );

``valid`` is reset and loaded every cycle; the flit has no reset and is loaded only in a cycle
with a ``valid`` bit set. Latency one cycle. Assertion: ``valid`` one-hot0 on both sides.

Technology wrappers (rtl/tech)
------------------------------

.. code-block:: systemverilog

   module ori_tech_clkgate (input clk_i, input en_i, input test_en_i, output clk_o);
   module ori_tech_sync #(parameter int unsigned Stages = 2, parameter bit ResetValue = 1'b0)
     (input clk_i, input rst_ni, input d_i, output q_o);
   module ori_tech_ram_1p #(parameter int unsigned Width = 32, parameter int unsigned Depth = 64)
     (input clk_i, input req_i, input we_i, input [$clog2(Depth)-1:0] addr_i,
      input [Width-1:0] wdata_i, output [Width-1:0] rdata_o);       // read data next cycle
   module ori_tech_ram_2p #(parameter int unsigned Width = 32, parameter int unsigned Depth = 64)
     (input clk_i, input wr_en_i, input [$clog2(Depth)-1:0] wr_addr_i, input [Width-1:0] wr_data_i,
      input rd_en_i, input [$clog2(Depth)-1:0] rd_addr_i, output [Width-1:0] rd_data_o);

The clock gate is a latch-based integrated clock gate model (enable latched while the clock is
low, ``en_i | test_en_i``). The RAM models hold read data until the next read; they have no
reset, and nothing relies on their contents before a write.

ori_sync and ori_rst_sync (rtl/common)
--------------------------------------
``ori_sync`` (one bit over ``ori_tech_sync``) and ``ori_rst_sync`` (asynchronous assert,
synchronous de-assert over two flops, ``scan_mode_i`` passes the pin reset). Every clock or
reset crossing goes through them.

Microarchitecture
-----------------

This section describes the implementation of each cell in ``rtl/common`` and ``rtl/tech``; the
port lists above are unchanged. Parameter ranges are checked at elaboration
(```ORI_ASSERT_INIT``); the concurrent assertions named below use the ```ORI_ASSERT`` macros and
are disabled while ``rst_ni`` is low.

ori_secded_enc: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
``ChkW`` is a ``localparam`` of the parameter port list, equal to
``ori_pkg::secded_chk_w(DataW)``; only ``DataW`` is set by the instance (4 to 128). The table of
data columns is built at elaboration from ``ori_pkg::secded_data_col(DataW, i)``, the one
definition that encoder and decoder share, exactly as the code specifies: for each odd weight
from 3 up to ``ChkW``, every ``ChkW``-bit value of that weight in ascending order, the first
``DataW`` of them. A second constant function transposes it into one row mask per check
bit, and check bit ``j`` is ``^(data_i & row_j)``: one XOR tree per check bit, of at most about
``DataW / 2`` inputs (36 on the (72,64) code). The elaboration check ``ColTblComplete`` fails if
the list of odd-weight values were shorter than ``DataW``. Combinational, no clock; the output
codeword is ``{chk, data_i}``.

ori_secded_dec: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
The columns of the whole codeword are the data columns from the same package function
``ori_pkg::secded_data_col``, then the unit vectors of the check bits; the elaboration check
``ColTblHsiao`` confirms that every column is of odd weight and that no two columns are equal. The logic has three levels:

* syndrome: per check bit, an XOR tree over the data bits of its row and the received check bit
  (``H * c`` over GF(2));
* match: per codeword bit, one comparator of the syndrome against the constant column of that
  bit (a ``ChkW``-input AND of true or inverted syndrome bits); since the columns are distinct,
  at most one matches;
* correction: ``cw_o = cw_i ^ match``, so a single-bit error in a data or a check bit is flipped
  back and ``cw_o`` is a codeword again.

``single_o`` is the OR of the match vector; ``double_o`` is a nonzero syndrome with no match (all
nonzero even-weight syndromes and the unused odd-weight ones). With no match ``cw_o`` equals
``cw_i``, so an uncorrectable codeword passes through unchanged. ``data_o`` is the low
``DataW`` bits of ``cw_o``. The depth after synthesis to two-input gates (Yosys ``synth``,
``abc -g`` with simple gates, ``ltp -noff``) was 18 levels on the longest path for ``DataW = 64``
and 14 for ``DataW = 13``; no timing run was made on ASAP7 cells. The cell has no clock, so its
properties are checked at elaboration (above) rather than by concurrent assertions.

ori_parity: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^
``data_i`` of ``Width`` bits in, ``parity_o = ^data_i`` out (even parity: the word with its
parity bit has an even number of ones). Combinational.

ori_rr_arb: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^
* Levels: a request belongs to level ``prio_i`` (``0`` to ``NumLevels - 1``; a larger value
  counts as level ``NumLevels - 1``, so no request is ever dropped, and with ``NumLevels = 1``
  ``prio_i`` is ignored). The requests of the highest level that has any are kept (one
  comparator per requester and level, then a select of ``NumLevels`` steps).
* Pointer: a thermometer mask register ``mask_q`` (bit ``i`` set when ``i`` is at or after the
  pointer), reset to all ones (pointer 0).
* Grant: the lowest set bit of ``requests & mask_q`` and the lowest set bit of all kept requests
  are found in parallel by prefix-OR chains; the first is taken when any masked request exists,
  else the second. This is the first requester at or after the pointer, wrapping at ``NumReq``.
  ``gnt_idx_o`` is the OR of the indices of the set grant bits; ``gnt_valid_o`` is high when any
  request is present.
* Update: when ``update_i`` and ``gnt_valid_o`` are high, the mask becomes the bits strictly
  above the granted index (all zero after a grant at the last index, so the next search starts
  at 0). Without ``update_i`` the pointer holds, so a grant that was not used is offered again.
* ``NumReq = 1`` gives ``gnt_o = req_i`` and a 1-bit ``gnt_idx_o`` that is always 0.
* Assertions: ``GntOneHot0``, ``GntOnlyToReq``, ``GntWhenReq``, ``GntValidIsAnyGnt``,
  ``GntIdxMatchesGnt``.

The longest path after generic synthesis (as for the decoder) was 16 levels for ``NumReq = 8``,
``NumLevels = 1``.

ori_fifo: implementation
^^^^^^^^^^^^^^^^^^^^^^^^
``Depth`` entries of ``data_t`` in flops without reset, written at the write pointer when
``wr_valid_i && wr_ready_o``; ``rd_data_o`` is the entry at the read pointer (a multiplexer
after the storage flops). Write pointer, read pointer (``max(1, clog2(Depth))`` bits) and the
level counter are reset control state; each pointer wraps to 0 by comparison with
``Depth - 1``, so any depth works. ``wr_ready_o`` is ``level != Depth`` and ``rd_valid_o`` is
``level != 0``, both decoded from the level register only. A push and a pop in the same cycle
leave the level unchanged. ``clr_i`` resets pointers and level at the next edge and takes
precedence over a push or pop of the same cycle. Full throughput (one write and one read per
cycle) needs ``Depth >= 2``; with ``Depth = 1`` the FIFO alternates between full and empty.
Assertions: ``NoWriteWhenFull`` and ``NoReadWhenEmpty`` (on the internal push and pop),
``LevelInRange``, ``WrPtrInRange`` and ``RdPtrInRange`` (generated only where the register width
can hold a value out of range), and ``PtrsMatchLevel`` (equal pointers exactly when empty or
full). A sender that must never see the FIFO full (a credit-protected buffer) asserts
``wr_ready_o`` at its own write.

ori_credit_counter: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
One register of ``clog2(Depth + 1)`` bits, reset to ``Depth``. Next value: minus one on
``consume_i`` alone, plus one on ``return_i`` alone, unchanged on both or neither.
``avail_o = (count != 0) || return_i`` is the only combinational path from an input to an
output: the credit that arrives in a cycle can be consumed in the same cycle (zero bubble), and
the count then stays at 0. ``full_o`` and ``count_o`` are decoded from the register. Assertions:
``NoConsumeWithoutCredit`` (``consume_i`` implies ``avail_o``), ``NoReturnWhenFull`` (a credit
cannot come back when none is outstanding) and ``CountInRange`` (count never above ``Depth``;
a count below zero would need a consume without credit).

ori_credit_return: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
Per VC a credit register ``credit_q`` and an owed count ``owed_q`` of ``clog2(Depth + 1)`` bits,
both reset to zero. ``credit_d = leave_i || disc_i || owed_q != 0``. The count update is a
select among ``owed_q + 1`` (both due), ``owed_q - 1`` (none due and ``owed_q`` nonzero) and
``owed_q``, so no adder of the due count is needed. The bound holds because every owed credit
belongs to a buffer slot that the sender counts as taken: buffered flits, owed credits and
credits in flight of a VC never exceed ``Depth``. Assertion ``OwedBounded``. Users: every router
input port (``ori_router_input``) and the NI ejection port (``ori_ni_eject``).

ori_onehot_mux: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
``data_o`` is the OR over ``i`` of ``data_i[i]`` where ``sel_i[i]`` is set: one AND per data bit
and input and a ``NumIn``-input OR tree per data bit, no priority chain and no index decode. A
select with two bits set would OR two inputs together; the assertion ``SelOnehot`` rules it out.
The assertion form chosen is the concurrent one: a combinational immediate assertion would also
fire on a select that settles within the cycle and on registers of random initial value before
reset, which the concurrent form (sampled at the edge, disabled in reset) does not. Users: the
stage-1 register select (``ori_router_input``), the crossbar (``ori_router_output``), the VC
buffer read (``ori_router_vc_buf``), the input-stage field select (``ori_router_sw_alloc``), the
class select at injection (``ori_ni_inject``) and the rebuilt-tail select (``ori_link_rx``).

ori_link_tx: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^
Two registers: ``valid_q`` (``$bits(fwd_i.valid)`` bits, reset, loaded every cycle) and ``flit_q``
(``$bits(fwd_i.flit)`` bits, no reset, enabled by ``|fwd_i.valid``). ``fwd_o`` is
``{flit_q, valid_q}``. Assertions ``ValidInOnehot`` and ``ValidOutOnehot``. Users: every router
output port (``ori_router_output``) and the NI injection port (``ori_ni_inject``).

ori_tech_clkgate: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
Behavioural model of a latch-based integrated clock gate: the latch ``en_latch`` (block
``icg_en_latch``) is transparent while ``clk_i`` is low and takes ``en_i || test_en_i``;
``clk_o = clk_i && en_latch``. An enable that changes while the clock is high therefore takes
effect at the next rising edge, without a glitch. This latch is intended and is the only latch
in these cells; Verilator's latch warning is switched off around it with a comment, and the
elaboration check has to accept exactly this one (Yosys ``$dlatch`` in module
``ori_tech_clkgate``, driving ``en_latch``). Under ``SYNTHESIS`` the wrapper instantiates the
ASAP7 integrated clock-gate cell ``ICGx2_ASAP7_75t_R`` instead (``CLK``, ``ENA`` = ``en_i``,
``SE`` = ``test_en_i``, ``GCLK``); ``make elab`` reads that cell from the platform's liberty
file as a black box.

ori_tech_sync and ori_sync: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
``ori_tech_sync`` is a shift register of ``Stages`` (at least 2) flops ``sync_q`` with
asynchronous reset to ``ResetValue``; ``q_o`` is the last flop. ``ori_sync`` has the same
parameters and ports (``Stages``, ``ResetValue``; ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``) and
only instantiates ``ori_tech_sync`` as ``u_tech_sync``, so that the design uses one common cell
for every bit crossing and the technology flow finds all synchronizer flops in one module. Only
levels, or gray-coded buses with one instance per bit, may cross.

ori_rst_sync: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^
Ports ``clk_i``, ``rst_ni``, ``scan_mode_i``, ``rst_no``. An ``ori_tech_sync`` with two stages,
reset value 0 and a constant 1 at ``d_i``: ``rst_ni`` low clears both flops at once (asynchronous
assertion); after ``rst_ni`` rises, ``rst_no`` rises at the second rising edge of ``clk_i``
(synchronous de-assertion). ``scan_mode_i`` high selects ``rst_ni`` directly, so the test
controller drives the domain reset in scan; it is static during functional operation.

ori_tech_ram_1p and ori_tech_ram_2p: implementation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^
Behavioural models with an array ``mem_q`` and a read-data register, no reset. One-port: a
request with ``we_i`` writes, one without reads, and ``rdata_o`` holds the last read word through
idle and write cycles. Two-port: independent write and read ports on one clock; a read of the
address written in the same cycle returns the old word in the model, and callers do not rely
on it, as a macro may differ. ``Depth >= 2``. Assertions: address in range on every access,
generated where ``Depth`` is not a power of two; they have no reset input, so they are always
enabled. The implementation flow maps arrays over 4,096 bits to the platform's memory macros
(one port, no write mask) and leaves smaller arrays in flops.
