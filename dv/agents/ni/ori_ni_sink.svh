// ori_ni_sink: sink on the ejection side of one ori_ni_flit_port (ori_ni_if). Drives
// ej_ready[c] high with a programmable probability, takes every flit with ej_valid[c] &&
// ej_ready[c], reports it and reassembles packets per class.
//
// API
//   new(name, vif, node)  vif: the port's ori_ni_if; node: this endpoint's node ID (dst of
//                         every reassembled packet)
//   run()                 sampling and drive loop, forever; start it with fork ... join_none
//   ready_pct[c]          percent chance that ej_ready[c] is high in a cycle (100: always,
//                         0: never; default 100); drawn anew every cycle
//   keep_flits            append every received flit to flit_q (an ori_ni_rx_flit_t record
//                         {cls, head, tail, poison, node, payload, cycle}); default off
//   pkt_q                 reassembled packets (head to tail of one class): src = node of the
//                         head flit, cls, payload words, poison if any flit had it, t_head_ej
//                         and t_tail_ej; default on (keep_pkts)
//   rx_flits, rx_pkts     counters; rx_flits_cls[c] per class
//   framing_errors        flits out of packet order: a flit without head outside a packet,
//                         a head inside one, or a flit whose node differs from its head's;
//                         each is reported with $error and also listed in error_log
//   last_rx_cycle         cycle of the most recent received flit
//   in_packet()           some class is between a head and its tail
// While rst_ni is low ej_ready is low, nothing counts and partial packets are dropped.
class ori_ni_sink;

  localparam int unsigned NumCls = ori_pkg::NumClasses;

  string                  name;
  virtual ori_ni_if       vif;
  int unsigned            node;
  int unsigned            ready_pct      [NumCls];
  bit                     keep_flits;
  bit                     keep_pkts;
  ori_ni_rx_flit_t        flit_q         [     $];
  ori_ni_packet           pkt_q          [     $];
  int unsigned            rx_flits;
  int unsigned            rx_flits_cls   [NumCls];
  int unsigned            rx_pkts;
  int unsigned            framing_errors;
  string                  error_log      [     $];
  int unsigned            last_rx_cycle;

  protected ori_ni_packet asm_pkt        [NumCls];

  function new(string agent_name, virtual ori_ni_if port_vif, int unsigned node_id);
    name                = agent_name;
    vif                 = port_vif;
    node                = node_id;
    this.keep_flits     = 1'b0;
    this.keep_pkts      = 1'b1;
    this.rx_flits       = 0;
    this.rx_pkts        = 0;
    this.framing_errors = 0;
    this.last_rx_cycle  = 0;
    for (int unsigned c = 0; c < NumCls; c++) begin
      ready_pct[c]    = 100;
      rx_flits_cls[c] = 0;
      asm_pkt[c]      = null;
    end
  endfunction

  function void set_ready_pct(int unsigned pct);
    for (int unsigned c = 0; c < NumCls; c++) ready_pct[c] = pct;
  endfunction

  function bit in_packet();
    for (int unsigned c = 0; c < NumCls; c++) begin
      if (asm_pkt[c] != null) return 1'b1;
    end
    return 1'b0;
  endfunction

  protected function void framing_error(string msg);
    string text;
    text = $sformatf("%s: cycle %0d: %s", name, vif.cycle, msg);
    framing_errors++;
    error_log.push_back(text);
    $error("%s", text);
  endfunction

  // One flit taken in the cycle that the current edge ends.
  protected function void take(int unsigned c);
    ori_ni_rx_flit_t rec;
    rec.cls     = c;
    rec.head    = vif.ej_head[c];
    rec.tail    = vif.ej_tail[c];
    rec.poison  = vif.ej_poison[c];
    rec.node    = vif.ej_node[c];
    rec.payload = vif.ej_payload[c];
    rec.cycle   = vif.cycle;
    rx_flits++;
    rx_flits_cls[c]++;
    last_rx_cycle = vif.cycle;
    if (keep_flits) flit_q.push_back(rec);
    if (rec.head) begin
      if (asm_pkt[c] != null) begin
        framing_error($sformatf(
                      "class %0d: head flit inside the packet from node %0d", c, asm_pkt[c].src));
      end
      asm_pkt[c]           = new(0, int'(rec.node), node, c, 0);
      asm_pkt[c].t_head_ej = rec.cycle;
    end else if (asm_pkt[c] == null) begin
      framing_error($sformatf(
                    "class %0d: flit without head outside a packet (node %0d)", c, rec.node));
      return;
    end else if (int'(rec.node) != asm_pkt[c].src) begin
      framing_error($sformatf(
                    "class %0d: flit from node %0d inside the packet from node %0d",
                    c,
                    rec.node,
                    asm_pkt[c].src
                    ));
    end
    asm_pkt[c].payload.push_back(rec.payload);
    if (rec.poison) asm_pkt[c].poison = 1'b1;
    if (rec.tail) begin
      asm_pkt[c].t_tail_ej = rec.cycle;
      rx_pkts++;
      if (keep_pkts) pkt_q.push_back(asm_pkt[c]);
      asm_pkt[c] = null;
    end
  endfunction

  task run();
    vif.ej_ready <= '0;
    forever begin
      @(posedge vif.clk_i);
      for (int unsigned c = 0; c < NumCls; c++) begin
        if (!vif.rst_ni) begin
          asm_pkt[c] = null;
          vif.ej_ready[c] <= 1'b0;
          continue;
        end
        if (vif.ej_valid[c] && vif.ej_ready[c]) take(c);
        vif.ej_ready[c] <= (ready_pct[c] >= 100) || ((ready_pct[c] > 0) && ($urandom_range(
            99
        ) < ready_pct[c]));
      end
    end
  endtask

endclass
