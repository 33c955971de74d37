// ori_ni_layout: the packet layouts of the AXI network interface specification ("Packet
// layouts"), written for the testbench from the specification, never from the RTL. A layout
// is a list of fields, least significant first, packed into one bit string that fills the
// payload of the first flit from bit 0, then the next flit. Shared by the MI, SI and
// end-to-end benches (packet builders and parsers in one place).
//   Request (VC2), AW and AR: type 1, tag 4, slot 4, epoch 4, len 8, size 3, burst 2, lock 1,
//     cache 4, prot 3, qos 4, user UserW, addr AddrW
//   W head (VC1): tag 4, slot 4, epoch 4, beats_m1 4, partial 1, user UserW; then the strobe
//     flits (only when partial: the strobes of every beat, beat 0 in the low bits), then the
//     beats, DataW / FlitW flits each, low part first
//   B (VC0, one flit): type 1 (0), tag 4, slot 4, epoch 4, resp 2, user UserW
//   R head (VC0): type 1 (1), tag 4, slot 4, epoch 4, resp 2, beats_m1 4, last 1, user UserW;
//     then the beats
// Fields above the layout are zero; rest reports nonzero bits there.
class ori_ni_layout;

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

  static function ori_ni_layout from_cfg(ori_pkg::cfg_t cfg);
    ori_ni_layout l;
    l = new(cfg.flit_data_w, cfg.axi_addr_w, cfg.axi_data_w, cfg.axi_user_w);
    return l;
  endfunction

  function int unsigned strb_w();
    return data_w / 8;
  endfunction

  function int unsigned flits_per_beat();
    return data_w / flit_w;
  endfunction

  // Request bits: 71 with the shipped widths, AW and AR alike.
  function int unsigned req_bits();
    return 1 + ori_pkg::TagW + ori_pkg::SlotW + ori_pkg::EpochW + 8 + 3 + 2 + 1 + 4 + 3 + 4 +
        user_w + addr_w;
  endfunction

  function int unsigned req_flits();
    return (req_bits() + flit_w - 1) / flit_w;
  endfunction

  function int unsigned strb_flits(int unsigned beats);
    return (beats * strb_w() + flit_w - 1) / flit_w;
  endfunction

  function int unsigned w_flits(int unsigned beats, bit partial);
    return 1 + (partial ? strb_flits(beats) : 0) + beats * flits_per_beat();
  endfunction

  function int unsigned r_flits(int unsigned beats);
    return 1 + beats * flits_per_beat();
  endfunction

  // Bits [pos +: width] of a bit string; advances pos.
  static function bit [63:0] field(bits_t s, ref int unsigned pos, input int unsigned width);
    bit [63:0] v;
    v = 64'(s >> pos);
    if (width < 64) v &= (64'(1) << width) - 1;
    pos += width;
    return v;
  endfunction

  // Puts the low width bits of v at pos; advances pos.
  static function void put(ref bits_t s, ref int unsigned pos, input bit [63:0] v,
                           input int unsigned width);
    bits_t m;
    m = (bits_t'(1) << width) - 1;
    s |= (bits_t'(v) & m) << pos;
    pos += width;
  endfunction

  function bit [127:0] flit_mask();
    return (128'(1) << flit_w) - 1;
  endfunction

  // Joins flit payloads into one bit string, flit 0 in the low bits.
  function bits_t join_flits(bit [127:0] pl[$]);
    bits_t s;
    s = '0;
    foreach (pl[i]) s |= bits_t'(pl[i] & flit_mask()) << (i * flit_w);
    return s;
  endfunction

  // Appends n flit payloads of a bit string.
  function void split_flits(bits_t s, int unsigned n, ref bit [127:0] pl[$]);
    for (int unsigned i = 0; i < n; i++) pl.push_back(128'(s >> (i * flit_w)) & flit_mask());
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------------------
  function bits_t pack_req(ori_ni_req_t r);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, r.is_ar, 1);
    put(s, p, r.tag, ori_pkg::TagW);
    put(s, p, r.slot, ori_pkg::SlotW);
    put(s, p, r.epoch, ori_pkg::EpochW);
    put(s, p, r.len, 8);
    put(s, p, r.size, 3);
    put(s, p, r.burst, 2);
    put(s, p, r.lock, 1);
    put(s, p, r.cache, 4);
    put(s, p, r.prot, 3);
    put(s, p, r.qos, 4);
    put(s, p, r.user, user_w);
    put(s, p, r.addr, addr_w);
    return s;
  endfunction

  function void unpack_req(bits_t s, output ori_ni_req_t r);
    int unsigned p;
    p       = 0;
    r.is_ar = field(s, p, 1) != 0;
    r.tag   = 4'(field(s, p, ori_pkg::TagW));
    r.slot  = 4'(field(s, p, ori_pkg::SlotW));
    r.epoch = 4'(field(s, p, ori_pkg::EpochW));
    r.len   = 8'(field(s, p, 8));
    r.size  = 3'(field(s, p, 3));
    r.burst = 2'(field(s, p, 2));
    r.lock  = 1'(field(s, p, 1));
    r.cache = 4'(field(s, p, 4));
    r.prot  = 3'(field(s, p, 3));
    r.qos   = 4'(field(s, p, 4));
    r.user  = 8'(field(s, p, user_w));
    r.addr  = field(s, p, addr_w);
    r.rest  = (s >> p) != 0;
  endfunction

  // Request flit payloads (req_flits() flits).
  function void req_payload(ori_ni_req_t r, ref bit [127:0] pl[$]);
    split_flits(pack_req(r), req_flits(), pl);
  endfunction

  // ---------------------------------------------------------------------------------------
  // W packet
  // ---------------------------------------------------------------------------------------
  function bits_t pack_w_head(ori_ni_whead_t h);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, h.tag, ori_pkg::TagW);
    put(s, p, h.slot, ori_pkg::SlotW);
    put(s, p, h.epoch, ori_pkg::EpochW);
    put(s, p, h.beats_m1, ori_pkg::BeatsW);
    put(s, p, h.partial, 1);
    put(s, p, h.user, user_w);
    return s;
  endfunction

  function void unpack_w_head(bits_t s, output ori_ni_whead_t h);
    int unsigned p;
    p          = 0;
    h.tag      = 4'(field(s, p, ori_pkg::TagW));
    h.slot     = 4'(field(s, p, ori_pkg::SlotW));
    h.epoch    = 4'(field(s, p, ori_pkg::EpochW));
    h.beats_m1 = 4'(field(s, p, ori_pkg::BeatsW));
    h.partial  = field(s, p, 1) != 0;
    h.user     = 8'(field(s, p, user_w));
    h.rest     = (s >> p) != 0;
  endfunction

  // Whole W packet: head, strobe flits when h.partial, then the beats (h.beats_m1 + 1 of
  // strb[] and data[]).
  function void w_payload(ori_ni_whead_t h, bit [MaxBeatStrbW-1:0] strb[$],
                          bit [MaxBeatDataW-1:0] data[$], ref bit [127:0] pl[$]);
    bits_t       sb;
    int unsigned beats;
    beats = int'(h.beats_m1) + 1;
    split_flits(pack_w_head(h), 1, pl);
    if (h.partial) begin
      sb = '0;
      for (int unsigned k = 0; k < beats; k++) begin
        sb |= (bits_t'(strb[k]) & ((bits_t'(1) << strb_w()) - 1)) << (k * strb_w());
      end
      split_flits(sb, strb_flits(beats), pl);
    end
    for (int unsigned k = 0; k < beats; k++) begin
      split_flits(bits_t'(data[k]) & ((bits_t'(1) << data_w) - 1), flits_per_beat(), pl);
    end
  endfunction

  // Strobes and data of a received W packet whose head is h; 0 when the flit count is wrong.
  function bit parse_w(ori_ni_whead_t h, bit [127:0] pl[$], ref bit [MaxBeatStrbW-1:0] strb[$],
                       ref bit [MaxBeatDataW-1:0] data[$]);
    int unsigned                    beats;
    int unsigned                    nsf;
    int unsigned                    fpb;
    bit          [           127:0] sp    [$];
    bits_t                          sbits;
    bit          [MaxBeatDataW-1:0] d;
    beats = int'(h.beats_m1) + 1;
    nsf   = h.partial ? strb_flits(beats) : 0;
    fpb   = flits_per_beat();
    if (pl.size() != 1 + nsf + beats * fpb) return 1'b0;
    for (int unsigned i = 0; i < nsf; i++) sp.push_back(pl[1+i]);
    sbits = join_flits(sp);
    for (int unsigned k = 0; k < beats; k++) begin
      if (h.partial) begin
        strb.push_back(
            MaxBeatStrbW'(sbits >> (k * strb_w())) & ((MaxBeatStrbW'(1) << strb_w()) - 1));
      end else begin
        strb.push_back((MaxBeatStrbW'(1) << strb_w()) - 1);
      end
      d = '0;
      for (int unsigned f = 0; f < fpb; f++) begin
        d |= MaxBeatDataW'(pl[1+nsf+k*fpb+f] & flit_mask()) << (f * flit_w);
      end
      data.push_back(d);
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------------------
  function bits_t pack_b(ori_ni_rsp_t r);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, 0, 1);
    put(s, p, r.tag, ori_pkg::TagW);
    put(s, p, r.slot, ori_pkg::SlotW);
    put(s, p, r.epoch, ori_pkg::EpochW);
    put(s, p, r.resp, ori_pkg::AxiRespW);
    put(s, p, r.user, user_w);
    return s;
  endfunction

  function bits_t pack_r_head(ori_ni_rsp_t r);
    bits_t       s;
    int unsigned p;
    s = '0;
    p = 0;
    put(s, p, 1, 1);
    put(s, p, r.tag, ori_pkg::TagW);
    put(s, p, r.slot, ori_pkg::SlotW);
    put(s, p, r.epoch, ori_pkg::EpochW);
    put(s, p, r.resp, ori_pkg::AxiRespW);
    put(s, p, r.beats_m1, ori_pkg::BeatsW);
    put(s, p, r.last, 1);
    put(s, p, r.user, user_w);
    return s;
  endfunction

  // A B flit or an R head flit.
  function void unpack_rsp(bits_t s, output ori_ni_rsp_t r);
    int unsigned p;
    p       = 0;
    r.is_r  = field(s, p, 1) != 0;
    r.tag   = 4'(field(s, p, ori_pkg::TagW));
    r.slot  = 4'(field(s, p, ori_pkg::SlotW));
    r.epoch = 4'(field(s, p, ori_pkg::EpochW));
    r.resp  = 2'(field(s, p, ori_pkg::AxiRespW));
    if (r.is_r) begin
      r.beats_m1 = 4'(field(s, p, ori_pkg::BeatsW));
      r.last     = field(s, p, 1) != 0;
    end else begin
      r.beats_m1 = '0;
      r.last     = 1'b1;
    end
    r.user = 8'(field(s, p, user_w));
    r.rest = (s >> p) != 0;
  endfunction

  // Beats of a received R packet (after its head), n flits per beat.
  function void parse_r_beats(bit [127:0] pl[$], ref bit [MaxBeatDataW-1:0] data[$]);
    int unsigned                    fpb;
    bit          [MaxBeatDataW-1:0] d;
    fpb = flits_per_beat();
    for (int unsigned k = 0; 1 + k * fpb < pl.size(); k++) begin
      d = '0;
      for (int unsigned f = 0; f < fpb && 1 + k * fpb + f < pl.size(); f++) begin
        d |= MaxBeatDataW'(pl[1+k*fpb+f] & flit_mask()) << (f * flit_w);
      end
      data.push_back(d);
    end
  endfunction

endclass
