// ori_mi_layout: the packet layouts of the AXI network interface specification ("Packet
// layouts"), written for the testbench from the specification: fields least significant
// first, packed into one bit string that fills the payload of the first flit from bit 0, then
// the next flit. Request (AW with its write sequence number, AR), W head, B and R head, and
// the strobe flits.
class ori_mi_layout;

  localparam int unsigned MaxBits = 512;
  typedef bit [MaxBits-1:0] bits_t;

  int unsigned flit_w;
  int unsigned addr_w;
  int unsigned data_w;
  int unsigned user_w;

  function new(int unsigned flit_w, int unsigned addr_w, int unsigned data_w, int unsigned user_w);
    this.flit_w = flit_w;
    this.addr_w = addr_w;
    this.data_w = data_w;
    this.user_w = user_w;
  endfunction

  function int unsigned strb_w();
    return data_w / 8;
  endfunction

  function int unsigned flits_per_beat();
    return data_w / flit_w;
  endfunction

  // AR: 63 bits on the shipped fabrics; AW: the same fields and wseq.
  function int unsigned req_bits(bit is_aw);
    return 1 + ori_pkg::TagW + 8 + 3 + 2 + 1 + 4 + 3 + 4 + user_w + addr_w +
        (is_aw ? ori_pkg::WseqW : 0);
  endfunction

  function int unsigned req_flits(bit is_aw);
    return (req_bits(is_aw) + flit_w - 1) / flit_w;
  endfunction

  function int unsigned strb_flits(int unsigned beats);
    return (beats * strb_w() + flit_w - 1) / flit_w;
  endfunction

  // Bits [pos +: width] of a bit string.
  static function bit [63:0] field(bits_t s, ref int unsigned pos, input int unsigned width);
    bit [63:0] v;
    v = 64'(s >> pos) & ((64'(1) << width) - 1);
    if (width == 64) v = 64'(s >> pos);
    pos += width;
    return v;
  endfunction

  static function void put(ref bits_t s, ref int unsigned pos, input bit [63:0] v,
                           input int unsigned width);
    bits_t m;
    m = (bits_t'(1) << width) - 1;
    s |= (bits_t'(v) & m) << pos;
    pos += width;
  endfunction

  // Joins flit payloads into one bit string, flit 0 in the low bits.
  function bits_t join_flits(bit [127:0] pl[$]);
    bits_t s;
    s = '0;
    foreach (pl[i]) s |= bits_t'(pl[i] & ((128'(1) << flit_w) - 1)) << (i * flit_w);
    return s;
  endfunction

  // Splits a bit string into n flit payloads.
  function void split_flits(bits_t s, int unsigned n, ref bit [127:0] pl[$]);
    for (int unsigned i = 0; i < n; i++) begin
      pl.push_back(128'(s >> (i * flit_w)) & ((128'(1) << flit_w) - 1));
    end
  endfunction

  // Request: type, tag, len, size, burst, lock, cache, prot, qos, user, addr, and wseq for an
  // AW.
  function void unpack_req(bits_t s, output ori_mi_req_t r);
    int unsigned p;
    p       = 0;
    r.is_ar = field(s, p, 1) != 0;
    r.tag   = 4'(field(s, p, ori_pkg::TagW));
    r.len   = 8'(field(s, p, 8));
    r.size  = 3'(field(s, p, 3));
    r.burst = 2'(field(s, p, 2));
    r.lock  = 1'(field(s, p, 1));
    r.cache = 4'(field(s, p, 4));
    r.prot  = 3'(field(s, p, 3));
    r.qos   = 4'(field(s, p, 4));
    r.user  = 8'(field(s, p, user_w));
    r.addr  = field(s, p, addr_w);
    r.wseq  = r.is_ar ? 4'd0 : 4'(field(s, p, ori_pkg::WseqW));
    r.rest  = (s >> p) != 0;
  endfunction

  // W head: tag, beats_m1, partial, wseq, user; the rest zero.
  function void unpack_w_head(bits_t s, output bit [3:0] tag, output int unsigned beats_m1,
                              output bit partial, output bit [3:0] wseq, output bit [7:0] user,
                              output bit rest);
    int unsigned p;
    p        = 0;
    tag      = 4'(field(s, p, ori_pkg::TagW));
    beats_m1 = int'(field(s, p, ori_pkg::BeatsW));
    partial  = field(s, p, 1) != 0;
    wseq     = 4'(field(s, p, ori_pkg::WseqW));
    user     = 8'(field(s, p, user_w));
    rest     = (s >> p) != 0;
  endfunction

  // B: type 0, tag, resp, user.
  function bits_t pack_b(bit [3:0] tag, bit [1:0] resp, bit [7:0] user);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, 0, 1);
    put(s, p, tag, ori_pkg::TagW);
    put(s, p, resp, ori_pkg::AxiRespW);
    put(s, p, user, user_w);
    return s;
  endfunction

  // R head: type 1, tag, resp, beats_m1, last, user.
  function bits_t pack_r_head(bit [3:0] tag, bit [1:0] resp, int unsigned beats_m1, bit last,
                              bit [7:0] user);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, 1, 1);
    put(s, p, tag, ori_pkg::TagW);
    put(s, p, resp, ori_pkg::AxiRespW);
    put(s, p, beats_m1, ori_pkg::BeatsW);
    put(s, p, last, 1);
    put(s, p, user, user_w);
    return s;
  endfunction

endclass
