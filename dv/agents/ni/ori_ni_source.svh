// ori_ni_source: packet source on the injection side of one ori_ni_flit_port (ori_ni_if).
// Per message class an unbounded queue of ori_ni_packet; the packet at its front is driven
// flit by flit on inj_valid[c]/inj_* (head on flit 0, tail on the last, node = dst), with
// inj_valid held high from head to tail (a class's packet is contiguous); the classes run
// independently, so their packets interleave at flit granularity on the port.
//
// API
//   new(name, vif)        vif: the port's ori_ni_if
//   send(pkt)             appends pkt to the queue of pkt.cls; pkt.t_create is kept as set by
//                         the creator (latency from it includes source queueing)
//   run()                 drive loop, forever; start it with fork ... join_none
//   gap_pct               percent chance, per class and cycle, of an idle cycle before the
//                         next packet starts (0: packets back to back)
//   pending()             packets queued or in transfer, over all classes
//   idle()                pending() == 0
//   flush()               drops every queued packet (use with reset)
//   sent_pkts, sent_flits counters of accepted packets (tail accepted) and flits;
//                         sent_flits_cls[c] per class
//   last_acc_cycle        cycle of the most recent accepted flit
// Each accepted packet gets t_head_acc / t_tail_acc (cycle of the handshake) and is appended
// to done_q when keep_done is set. While rst_ni is low nothing is driven and nothing counts;
// the packet in transfer is restarted from its head after reset.
class ori_ni_source;

  localparam int unsigned NumCls = ori_pkg::NumClasses;

  string                  name;
  virtual ori_ni_if       vif;
  int unsigned            gap_pct;
  bit                     keep_done;
  int unsigned            sent_pkts;
  int unsigned            sent_flits;
  int unsigned            sent_flits_cls [NumCls];
  int unsigned            last_acc_cycle;
  ori_ni_packet           done_q         [     $];

  protected ori_ni_packet queue_q        [NumCls] [$];
  protected ori_ni_packet cur            [NumCls];
  protected int unsigned  flit_idx       [NumCls];

  function new(string agent_name, virtual ori_ni_if port_vif);
    name                = agent_name;
    vif                 = port_vif;
    this.gap_pct        = 0;
    this.keep_done      = 1'b0;
    this.sent_pkts      = 0;
    this.sent_flits     = 0;
    this.last_acc_cycle = 0;
    for (int unsigned c = 0; c < NumCls; c++) begin
      cur[c]            = null;
      flit_idx[c]       = 0;
      sent_flits_cls[c] = 0;
    end
  endfunction

  function void send(ori_ni_packet pkt);
    if (pkt.cls >= NumCls || pkt.len() == 0) begin
      $fatal(1, "%s: illegal packet (%s)", name, pkt.sprint());
    end
    queue_q[pkt.cls].push_back(pkt);
  endfunction

  function int unsigned pending();
    int unsigned count;
    count = 0;
    for (int unsigned c = 0; c < NumCls; c++) begin
      count += queue_q[c].size() + ((cur[c] != null) ? 1 : 0);
    end
    return count;
  endfunction

  function bit idle();
    return pending() == 0;
  endfunction

  function int unsigned queued(int unsigned cls);
    return queue_q[cls].size() + ((cur[cls] != null) ? 1 : 0);
  endfunction

  function void flush();
    for (int unsigned c = 0; c < NumCls; c++) begin
      queue_q[c].delete();
      cur[c]      = null;
      flit_idx[c] = 0;
    end
  endfunction

  // Drives the flit flit_idx[c] of cur[c], or nothing.
  protected function void drive(int unsigned c);
    ori_ni_packet pkt;
    pkt = cur[c];
    if (pkt == null) begin
      vif.inj_valid[c]   <= 1'b0;
      vif.inj_head[c]    <= 1'b0;
      vif.inj_tail[c]    <= 1'b0;
      vif.inj_poison[c]  <= 1'b0;
      vif.inj_node[c]    <= '0;
      vif.inj_payload[c] <= '0;
    end else begin
      vif.inj_valid[c]   <= 1'b1;
      vif.inj_head[c]    <= (flit_idx[c] == 0);
      vif.inj_tail[c]    <= (flit_idx[c] + 1 == pkt.len());
      vif.inj_poison[c]  <= 1'b0;
      vif.inj_node[c]    <= ori_pkg::MaxNodeW'(pkt.dst);
      vif.inj_payload[c] <= pkt.payload[flit_idx[c]];
    end
  endfunction

  task run();
    for (int unsigned c = 0; c < NumCls; c++) drive(c);
    forever begin
      @(posedge vif.clk_i);
      for (int unsigned c = 0; c < NumCls; c++) begin
        if (!vif.rst_ni) begin
          // The packet in transfer starts again from its head after reset.
          if (cur[c] != null) queue_q[c].push_front(cur[c]);
          cur[c]      = null;
          flit_idx[c] = 0;
          drive(c);
          continue;
        end
        // Handshake of the cycle that this edge ends.
        if (vif.inj_valid[c] && vif.inj_ready[c] && cur[c] != null) begin
          sent_flits++;
          sent_flits_cls[c]++;
          last_acc_cycle = vif.cycle;
          if (flit_idx[c] == 0) cur[c].t_head_acc = vif.cycle;
          if (flit_idx[c] + 1 == cur[c].len()) begin
            cur[c].t_tail_acc = vif.cycle;
            sent_pkts++;
            if (keep_done) done_q.push_back(cur[c]);
            cur[c]      = null;
            flit_idx[c] = 0;
          end else begin
            flit_idx[c]++;
          end
        end
        if (cur[c] == null && queue_q[c].size() > 0) begin
          if (gap_pct == 0 || $urandom_range(99) >= gap_pct) begin
            cur[c]      = queue_q[c].pop_front();
            flit_idx[c] = 0;
          end
        end
        drive(c);
      end
    end
  endtask

endclass
