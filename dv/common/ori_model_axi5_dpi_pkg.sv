// ori_model_axi5_dpi_pkg: DPI-C imports of the AXI5 poison and data-check model (dv/model,
// ori_model_axi5.cpp and ori_model_axi5_dpi.cpp). Agents and scoreboards take the check bits
// they drive and expect, and the expected poison and response of every beat, from here,
// never from the design. Flags are int: 0 false, nonzero true.
package ori_model_axi5_dpi_pkg;

  // 1 when the endpoint of router carries the AXI5 extensions in configuration cfg (0 edge
  // XY, 1 edge YX, 2 sensor hub).
  import "DPI-C" function int ori_model_axi5_on(
    input int cfg,
    input int router
  );
  // WPOISON and RPOISON width: one bit per 64 data bits, at least one.
  import "DPI-C" function int ori_model_axi5_poison_w(input int data_w);
  // Odd-parity check bits of the low n (1..8) bytes of word, bit i for byte i.
  import "DPI-C" function int ori_model_axi5_chk(
    input longint word,
    input int     n
  );
  // One W beat: bit 0 poisoned in the network, 1 data-check event at the MI, 2 WPOISON at
  // the subordinate, 3 WSTRB 0 at the subordinate.
  localparam int W5Poisoned = 1;
  localparam int W5MiEvent = 2;
  localparam int W5SubPoison = 4;
  localparam int W5StrbZero = 8;
  import "DPI-C" function int ori_model_axi5_w_beat(
    input int mi_axi5,
    input int si_axi5,
    input int wpoison,
    input int chk_err,
    input int net_poison
  );
  // BRESP at the manager of a write that reached its subordinate.
  import "DPI-C" function int ori_model_axi5_bresp(
    input int si_axi5,
    input int any_poisoned,
    input int sub_bresp
  );
  // One R beat: bits 1:0 RRESP at the manager, 2 RPOISON there, 3 data-check event at the SI,
  // 4 poisoned in the network.
  localparam int R5Rpoison = 4;
  localparam int R5SiEvent = 8;
  localparam int R5Poisoned = 16;
  import "DPI-C" function int ori_model_axi5_r_beat(
    input int si_axi5,
    input int mi_axi5,
    input int rpoison,
    input int chk_err,
    input int net_poison,
    input int sub_rresp
  );
  // 1 when a request whose AxADDRCHK failed is answered SLVERR locally by the MI.
  import "DPI-C" function int ori_model_axi5_addr_slverr(
    input int mi_axi5,
    input int chk_err
  );

endpackage
