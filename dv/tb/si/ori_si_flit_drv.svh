// ori_si_flit_drv: drives the ejection side of the SI under test, as the NI flit port's
// ejection buffers would: per message class a queue of flits {head, tail, poison, node =
// source, payload}, presented on the ori_ni_if injection fields (wired to the SI's ej_*
// inputs). A presented flit stays until taken (valid held, as from a FIFO); a new flit is
// presented with probability 100 - gap_pct. hold[c] keeps class c from presenting a new flit
// (the directed W-before-AW case holds VC2 back). Packets of one class are contiguous, as one
// VC per class delivers them. While rst_ni is low nothing is presented.
class ori_si_flit_drv;

  localparam int unsigned NumCls = ori_pkg::NumClasses;

  virtual ori_ni_if vif;
  int unsigned      gap_pct;
  bit               hold          [NumCls];
  ori_si_flit_t     q             [NumCls] [$];
  int unsigned      taken         [NumCls];
  // Per source: AW heads taken on VC2, W heads presented on VC1, and the W packets presented
  // while their AW had not been taken yet (the W-overtakes-AW case).
  int unsigned      aw_taken[int];
  int unsigned      w_shown[int];
  int unsigned      overtakes;

  protected bit     presenting    [NumCls];

  function new(virtual ori_ni_if port_vif);
    vif       = port_vif;
    gap_pct   = 0;
    overtakes = 0;
    for (int unsigned c = 0; c < NumCls; c++) begin
      hold[c]       = 1'b0;
      presenting[c] = 1'b0;
      taken[c]      = 0;
    end
  endfunction

  function void push(int unsigned c, ori_si_flit_t f);
    q[c].push_back(f);
  endfunction

  function bit idle();
    for (int unsigned c = 0; c < NumCls; c++) begin
      if (q[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void flush();
    for (int unsigned c = 0; c < NumCls; c++) begin
      q[c].delete();
      presenting[c] = 1'b0;
    end
  endfunction

  // Counts a W head presented; an overtake when its source's AW count is not past it.
  protected function void shown_w(int unsigned node);
    if (!w_shown.exists(node)) w_shown[node] = 0;
    if (!aw_taken.exists(node)) aw_taken[node] = 0;
    w_shown[node]++;
    if (aw_taken[node] < w_shown[node]) overtakes++;
  endfunction

  // Zeroes the per-source counts (after a reset, or once all is drained).
  function void clear_counts();
    aw_taken.delete();
    w_shown.delete();
  endfunction

  protected function void drive(int unsigned c);
    if (!presenting[c]) begin
      vif.inj_valid[c]   <= 1'b0;
      vif.inj_head[c]    <= 1'b0;
      vif.inj_tail[c]    <= 1'b0;
      vif.inj_poison[c]  <= 1'b0;
      vif.inj_node[c]    <= '0;
      vif.inj_payload[c] <= '0;
    end else begin
      vif.inj_valid[c]   <= 1'b1;
      vif.inj_head[c]    <= q[c][0].head;
      vif.inj_tail[c]    <= q[c][0].tail;
      vif.inj_poison[c]  <= q[c][0].poison;
      vif.inj_node[c]    <= ori_pkg::MaxNodeW'(q[c][0].node);
      vif.inj_payload[c] <= q[c][0].payload;
    end
  endfunction

  task run();
    for (int unsigned c = 0; c < NumCls; c++) drive(c);
    forever begin
      @(posedge vif.clk_i);
      for (int unsigned c = 0; c < NumCls; c++) begin
        if (!vif.rst_ni) begin
          presenting[c] = 1'b0;
          drive(c);
          continue;
        end
        if (presenting[c] && vif.inj_valid[c] && vif.inj_ready[c]) begin
          if (c == int'(ori_pkg::MsgReq) && q[c][0].head && !q[c][0].payload[0]) begin
            if (!aw_taken.exists(q[c][0].node)) aw_taken[q[c][0].node] = 0;
            aw_taken[q[c][0].node]++;
          end
          void'(q[c].pop_front());
          taken[c]++;
          presenting[c] = 1'b0;
        end
        if (!presenting[c] && q[c].size() > 0 && !hold[c]) begin
          presenting[c] = (gap_pct == 0) || ($urandom_range(99) >= gap_pct);
          if (presenting[c] && c == int'(ori_pkg::MsgWdata) && q[c][0].head) shown_w(q[c][0].node);
        end
        drive(c);
      end
    end
  endtask

endclass
