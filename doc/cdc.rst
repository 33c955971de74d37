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

The five AXI channels of one interface, each through an ``ori_cdc_fifo``: AW, W and AR from the
manager side to the subordinate side, B and R back. Depths: AW, AR and B ``Cfg.cdc_depth``
(8); W at an MI and R at an SI hold two whole bursts (32 entries); the other direction's W or R
``Cfg.cdc_depth``.

Reset: the interface's endpoint reset and the NoC reset are each synchronized into both domains
(``ori_rst_sync``); each side of the FIFOs is reset when either reset is asserted, asserted
asynchronously and released synchronously in its own domain. A reset of one side therefore
empties both sides of that interface's FIFOs, and the rest of the fabric keeps running.
Traffic is fenced first by quiesce (architecture, section 9).

ori_apb_cdc
-----------

Carries one APB4 transfer at a time from ``clk_cfg`` to ``clk_noc`` and its response back:
a four-phase request/acknowledge handshake (request level toggles through ``ori_sync``, the
transfer's address, data, strobe, protection and direction held stable in the source domain
while the request is up), then ``pready`` with ``prdata`` and ``pslverr``.

ori_rst_sync
------------

Asynchronous assert, synchronous de-assert through two flops; in scan mode (``scan_mode_i``)
the pin reset passes directly.
