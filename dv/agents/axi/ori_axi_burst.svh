// ori_axi_burst: AXI4 burst arithmetic (AMBA AXI protocol specification, "Burst addressing"):
// the address of each beat for FIXED, INCR and WRAP bursts, the byte lanes a beat uses, and the
// legality rules of the network interfaces' specification ("Burst legality"). Static
// functions only.
class ori_axi_burst;

  // Address of beat n (0-based). INCR from the start address aligned to the size after the
  // first beat; WRAP inside the container of (len + 1) << size bytes; FIXED always addr.
  static function bit [63:0] beat_addr(bit [63:0] addr, int unsigned len, int unsigned size,
                                       bit [1:0] burst, int unsigned n);
    bit [63:0] bytes;
    bit [63:0] aligned;
    bit [63:0] container;
    bit [63:0] wrap_base;
    bytes   = 64'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (burst == ori_pkg::AxiBurstFixed || n == 0) return addr;
    if (burst == ori_pkg::AxiBurstWrap) begin
      container = bytes * 64'(len + 1);
      wrap_base = addr & ~(container - 1);
      return wrap_base + ((aligned - wrap_base + 64'(n) * bytes) & (container - 1));
    end
    return aligned + 64'(n) * bytes;
  endfunction

  // Byte-lane mask of beat n on a bus of strb_w lanes: the bytes from the beat address up to
  // the end of its size-aligned container.
  static function bit [MaxStrbW-1:0] lane_mask(bit [63:0] addr, int unsigned len, int unsigned size,
                                               bit [1:0] burst, int unsigned n,
                                               int unsigned strb_w);
    bit          [        63:0] a;
    int unsigned                bytes;
    int unsigned                lo;
    int unsigned                hi;
    bit          [MaxStrbW-1:0] mask;
    a     = beat_addr(addr, len, size, burst, n);
    bytes = 1 << size;
    lo    = int'(a & 64'(strb_w - 1));
    hi    = (lo & ~(bytes - 1)) + bytes - 1;
    mask  = '0;
    for (int unsigned i = lo; i <= hi && i < strb_w; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Legality of the network interfaces' specification: len at most 15; WRAP of 2, 4, 8 or 16
  // beats with a size-aligned start; size at most log2(strb_w); INCR within one 4 KiB page;
  // burst type 3 (reserved) is illegal too.
  static function bit legal(bit [63:0] addr, int unsigned len, int unsigned size, bit [1:0] burst,
                            int unsigned strb_w);
    bit [63:0] bytes;
    bit [63:0] aligned;
    bit [63:0] last_byte;
    bytes = 64'(1) << size;
    if (len > 15) return 1'b0;
    if (bytes > 64'(strb_w)) return 1'b0;
    if (burst == 2'b11) return 1'b0;
    if (burst == ori_pkg::AxiBurstWrap) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 1'b0;
      if ((addr & (bytes - 1)) != 0) return 1'b0;
    end
    if (burst == ori_pkg::AxiBurstIncr) begin
      aligned   = addr & ~(bytes - 1);
      last_byte = aligned + bytes * 64'(len + 1) - 1;
      if ((addr >> 12) != (last_byte >> 12)) return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
