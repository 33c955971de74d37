// ori_axi5: check bits of the AXI5 data and address checks (architecture, "AXI5 poison and
// data check": odd parity per byte, every byte lane whatever the strobes), taken from the
// reference model over DPI (ori_model_axi5_dpi_pkg), never from the design. Static
// functions only.
class ori_axi5;

  // Check bits of the low n_bytes bytes of a data word, bit i for byte lane i.
  static function bit [MaxStrbW-1:0] data_chk(bit [MaxDataW-1:0] data, int unsigned n_bytes);
    bit [MaxStrbW-1:0] chk;
    chk = '0;
    for (int unsigned k = 0; k * 8 < n_bytes; k++) begin
      chk[8*k+:8] = 8'(ori_model_axi5_chk(longint'(data[64*k+:64]),
                                          (n_bytes - 8 * k >= 8) ? 8 : int'(n_bytes - 8 * k)));
    end
    return chk;
  endfunction

  // Check bits of the low addr_w / 8 bytes of an address.
  static function bit [MaxAddrChkW-1:0] addr_chk(bit [MaxAddrW-1:0] addr, int unsigned addr_w);
    return MaxAddrChkW'(ori_model_axi5_chk(longint'(addr), int'(addr_w / 8)));
  endfunction

  // Lanes of the low n_bytes bytes whose check bit differs from the model's.
  static function bit [MaxStrbW-1:0] data_bad(bit [MaxDataW-1:0] data, bit [MaxStrbW-1:0] chk,
                                              int unsigned n_bytes);
    bit [MaxStrbW-1:0] lanes;
    lanes = (MaxStrbW'(1) << n_bytes) - 1;
    return (chk ^ data_chk(data, n_bytes)) & lanes;
  endfunction

  static function bit [MaxAddrChkW-1:0] addr_bad(bit [MaxAddrW-1:0] addr, bit [MaxAddrChkW-1:0] chk,
                                                 int unsigned addr_w);
    bit [MaxAddrChkW-1:0] lanes;
    lanes = (MaxAddrChkW'(1) << (addr_w / 8)) - 1;
    return (chk ^ addr_chk(addr, addr_w)) & lanes;
  endfunction

endclass
