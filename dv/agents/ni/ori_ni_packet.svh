// ori_ni_packet: one packet of the NI-side agent, as sent by ori_ni_source or as reassembled
// by ori_ni_sink.
//   id        number given by the creator (a scoreboard key; not carried by the network)
//   src, dst  node IDs; cls the message class (= VC); payload[i] the payload of flit i, in
//             the low bits of a MaxDataW-bit word; len() = payload.size(), 1 or more flits
//   poison    received packet: some flit had poison set (ignored on injection)
//   t_create  cycle the packet was created; the source keeps it, so latency measured from it
//             includes queueing in the unbounded source queue
//   t_head_acc, t_tail_acc  cycles in which the source's head and tail flit were accepted
//   t_head_ej, t_tail_ej    cycles in which the sink took the head and the tail flit
// new(id, src, dst, cls, num_flits, data_w, t_create): payload of len random words of data_w bits.
// compare(other, msg): 1 when src, dst, cls, length and every payload word agree; the first
// difference is described in msg.
class ori_ni_packet;

  int unsigned                id;
  int unsigned                src;
  int unsigned                dst;
  int unsigned                cls;
  logic        [MaxDataW-1:0] payload    [$];
  bit                         poison;
  int unsigned                t_create;
  int unsigned                t_head_acc;
  int unsigned                t_tail_acc;
  int unsigned                t_head_ej;
  int unsigned                t_tail_ej;

  function new(int unsigned pkt_id = 0, int unsigned src_node = 0, int unsigned dst_node = 0,
               int unsigned msg_cls = 0, int unsigned num_flits = 0, int unsigned data_w = 64,
               int unsigned created = 0);
    id         = pkt_id;
    src        = src_node;
    dst        = dst_node;
    cls        = msg_cls;
    poison     = 1'b0;
    t_create   = created;
    t_head_acc = 0;
    t_tail_acc = 0;
    t_head_ej  = 0;
    t_tail_ej  = 0;
    for (int unsigned i = 0; i < num_flits; i++) begin
      payload.push_back(random_word(data_w));
    end
  endfunction

  // Random word of data_w bits, from $urandom (seeded by the simulator's fixed seed).
  static function logic [MaxDataW-1:0] random_word(int unsigned data_w);
    logic [MaxDataW-1:0] word;
    for (int unsigned b = 0; b < MaxDataW; b += 32) begin
      word[b+:32] = $urandom();
    end
    if (data_w < MaxDataW) word &= (MaxDataW'(1) << data_w) - 1;
    return word;
  endfunction

  function int unsigned len();
    return payload.size();
  endfunction

  function bit compare(ori_ni_packet other, output string msg);
    msg = "";
    if (other.src != src || other.dst != dst || other.cls != cls) begin
      msg = $sformatf(
          "src/dst/class %0d/%0d/%0d, expected %0d/%0d/%0d",
          other.src,
          other.dst,
          other.cls,
          src,
          dst,
          cls
      );
      return 1'b0;
    end
    if (other.len() != len()) begin
      msg = $sformatf("length %0d flits, expected %0d", other.len(), len());
      return 1'b0;
    end
    for (int unsigned i = 0; i < len(); i++) begin
      if (other.payload[i] !== payload[i]) begin
        msg = $sformatf("flit %0d payload %h, expected %h", i, other.payload[i], payload[i]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string sprint();
    return $sformatf("packet %0d %0d->%0d class %0d, %0d flits, created %0d", id, src, dst, cls,
                     len(), t_create);
  endfunction

endclass
