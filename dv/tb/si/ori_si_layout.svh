// ori_si_layout: the packet layouts of the AXI network interface specification ("Packet
// layouts"), written for the testbench independently of the RTL. A layout is a list of fields,
// least significant first, packed into one bit string that fills flit payloads from bit 0.
// Widths come from the configuration struct: FlitW, DataW (n = DataW / FlitW flits per beat),
// AddrW, UserW; TagW = 4, RespW = 2.
//   req_flits(t)         request packet (AW or AR) of a transaction, one flit list
//   w_flits(t)           write data packet: head, strobe flits when partial, beats
//   strb_flits(beats)    number of strobe flits, ceil(beats * StrbW / FlitW)
//   rsp_head(payload)    fields of a B flit or an R head flit
class ori_si_layout;

  int unsigned flit_w;
  int unsigned data_w;
  int unsigned addr_w;
  int unsigned user_w;

  function new(ori_pkg::cfg_t cfg);
    flit_w = cfg.flit_data_w;
    data_w = cfg.axi_data_w;
    addr_w = cfg.axi_addr_w;
    user_w = cfg.axi_user_w;
  endfunction

  function int unsigned strb_w();
    return data_w / 8;
  endfunction

  function int unsigned flits_per_beat();
    return data_w / flit_w;
  endfunction

  function int unsigned strb_flits(int unsigned beats);
    return (beats * strb_w() + flit_w - 1) / flit_w;
  endfunction

  // Appends the low width bits of value to the bit string, least significant first.
  static function void put(ref bit bits[$], input bit [MaxPayW-1:0] value,
                           input int unsigned width);
    for (int unsigned i = 0; i < width; i++) bits.push_back(value[i]);
  endfunction

  // Cuts a bit string into flit payloads of flit_w bits (the last one zero-filled).
  function void to_flits(ref bit bits[$], ref logic [MaxPayW-1:0] pay[$]);
    logic        [MaxPayW-1:0] word;
    int unsigned               pos;
    pos = 0;
    while (pos < bits.size()) begin
      word = '0;
      for (int unsigned i = 0; i < flit_w && pos < bits.size(); i++) begin
        word[i] = bits[pos];
        pos++;
      end
      pay.push_back(word);
    end
  endfunction

  // Request: type, tag, len, size, burst, lock, cache, prot, qos, user, addr, and for an AW
  // the write sequence number.
  function void req_payload(ori_si_txn t, ref logic [MaxPayW-1:0] pay[$]);
    bit bits[$];
    put(bits, MaxPayW'(t.is_write ? 0 : 1), 1);
    put(bits, MaxPayW'(t.tag), 4);
    put(bits, MaxPayW'(t.len), 8);
    put(bits, MaxPayW'(t.size), 3);
    put(bits, MaxPayW'(t.burst), 2);
    put(bits, MaxPayW'(t.lock), 1);
    put(bits, MaxPayW'(t.cache), 4);
    put(bits, MaxPayW'(t.prot), 3);
    put(bits, MaxPayW'(t.qos), 4);
    put(bits, MaxPayW'(t.user), user_w);
    put(bits, MaxPayW'(t.addr), addr_w);
    if (t.is_write) put(bits, MaxPayW'(t.wseq), ori_pkg::WseqW);
    to_flits(bits, pay);
  endfunction

  // Write data: head {tag, beats_m1, partial, wseq, user of beat 0}, strobe flits (beat 0 in the
  // low bits) when some strobe bit is zero, then n flits per beat, low part first.
  function void w_payload(ori_si_txn t, ref logic [MaxPayW-1:0] pay[$]);
    bit                 bits [$];
    bit                 sbits[$];
    logic [MaxPayW-1:0] word;
    put(bits, MaxPayW'(t.tag), 4);
    put(bits, MaxPayW'(t.len), 4);
    put(bits, MaxPayW'(t.partial), 1);
    put(bits, MaxPayW'(t.wseq), ori_pkg::WseqW);
    put(bits, MaxPayW'(t.wuser[0]), user_w);
    to_flits(bits, pay);
    if (t.partial) begin
      for (int unsigned k = 0; k < t.beats(); k++) put(sbits, MaxPayW'(t.wstrb[k]), strb_w());
      to_flits(sbits, pay);
    end
    for (int unsigned k = 0; k < t.beats(); k++) begin
      for (int unsigned f = 0; f < flits_per_beat(); f++) begin
        word = '0;
        for (int unsigned i = 0; i < flit_w; i++) word[i] = t.wdata[k][f*flit_w+i];
        pay.push_back(word);
      end
    end
  endfunction

  // B flit {type 0, tag, resp, user}; R head {type 1, tag, resp, beats_m1, last, user}.
  function ori_si_rsp_head_t rsp_head(logic [MaxPayW-1:0] p);
    ori_si_rsp_head_t h;
    h.is_r = p[0];
    h.tag  = p[4:1];
    h.resp = p[6:5];
    if (!h.is_r) begin
      h.beats_m1 = 0;
      h.last     = 1'b1;
      h.user     = 8'(p >> 7) & ((8'd1 << user_w) - 1);
      h.rest     = p >> (7 + user_w);
    end else begin
      h.beats_m1 = p[10:7];
      h.last     = p[11];
      h.user     = 8'(p >> 12) & ((8'd1 << user_w) - 1);
      h.rest     = p >> (12 + user_w);
    end
    return h;
  endfunction

endclass
