// ori_net_scoreboard: end-to-end packet check of the network bench. Every packet handed to
// a source is added with add(); every packet a sink reassembles is checked with check():
// it must be the oldest outstanding packet of its (source, destination, class), which gives
// delivery in order per (source, destination, VC), and equal to it in length, payload and
// header fields (head and tail framing, source node, class), with poison clear. A packet
// never delivered stays outstanding and fails the final check; a duplicate or a packet
// nobody sent has no match and fails at once.
// With keep_done set, every matched packet (the sent copy, with the sink's t_head_ej and
// t_tail_ej added) is appended to done_q.
// Latency statistics: packets created in [meas_lo, meas_hi) are measured; tail latency is
// t_tail_ej - t_create (source queueing included), head latency t_head_ej - t_head_acc.
class ori_net_scoreboard;

  localparam int unsigned MaxNode = ori_pkg::MaxRouters;
  localparam int unsigned NumCls = ori_pkg::NumClasses;
  localparam int unsigned NumKeys = MaxNode * MaxNode * NumCls;

  int unsigned            errors;
  int unsigned            outstanding;
  int unsigned            added;
  int unsigned            matched;
  int unsigned            meas_lo;
  int unsigned            meas_hi;
  int unsigned            meas_pkts;
  int unsigned            meas_outstanding;
  longint unsigned        meas_tail_lat_sum;
  longint unsigned        meas_head_lat_sum;
  int unsigned            meas_tail_lat_max;
  int unsigned            max_errors_shown;
  bit                     keep_done;
  ori_ni_packet           done_q            [      $];

  protected ori_ni_packet exp_q             [NumKeys] [$];

  function new();
    errors           = 0;
    outstanding      = 0;
    added            = 0;
    matched          = 0;
    max_errors_shown = 20;
    keep_done        = 1'b0;
    clear_stats(0, 0);
  endfunction

  function void clear_stats(int unsigned lo, int unsigned hi);
    meas_lo           = lo;
    meas_hi           = hi;
    meas_pkts         = 0;
    meas_outstanding  = 0;
    meas_tail_lat_sum = 0;
    meas_head_lat_sum = 0;
    meas_tail_lat_max = 0;
  endfunction

  protected function int unsigned key(int unsigned src, int unsigned dst, int unsigned cls);
    return (src * MaxNode + dst) * NumCls + cls;
  endfunction

  protected function bit in_window(ori_ni_packet pkt);
    return (pkt.t_create >= meas_lo) && (pkt.t_create < meas_hi);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_errors_shown) $error("scoreboard: %s", msg);
  endfunction

  function void add(ori_ni_packet pkt);
    exp_q[key(pkt.src, pkt.dst, pkt.cls)].push_back(pkt);
    outstanding++;
    added++;
    if (in_window(pkt)) meas_outstanding++;
  endfunction

  function void check(ori_ni_packet rx);
    ori_ni_packet exp;
    string        msg;
    int unsigned  k;
    if (rx.src >= MaxNode || rx.dst >= MaxNode || rx.cls >= NumCls) begin
      fail($sformatf("received %s: node out of range", rx.sprint()));
      return;
    end
    k = key(rx.src, rx.dst, rx.cls);
    if (exp_q[k].size() == 0) begin
      fail($sformatf(
           "received %s at cycle %0d: no packet outstanding from %0d to %0d on VC %0d",
           rx.sprint(),
           rx.t_tail_ej,
           rx.src,
           rx.dst,
           rx.cls
           ));
      return;
    end
    exp = exp_q[k].pop_front();
    outstanding--;
    matched++;
    if (!exp.compare(rx, msg)) begin
      fail($sformatf(
           "%s received at cycle %0d (head %0d): %s", exp.sprint(), rx.t_tail_ej, rx.t_head_ej, msg
           ));
    end
    if (rx.poison) fail($sformatf("%s received with poison set", exp.sprint()));
    exp.t_head_ej = rx.t_head_ej;
    exp.t_tail_ej = rx.t_tail_ej;
    if (keep_done) done_q.push_back(exp);
    if (in_window(exp)) begin
      meas_outstanding--;
      meas_pkts++;
      meas_tail_lat_sum += longint'(32'(rx.t_tail_ej - exp.t_create));
      meas_head_lat_sum += longint'(32'(rx.t_head_ej - exp.t_head_acc));
      if (rx.t_tail_ej - exp.t_create > meas_tail_lat_max) begin
        meas_tail_lat_max = rx.t_tail_ej - exp.t_create;
      end
    end
  endfunction

  function real avg_tail_latency();
    return (meas_pkts == 0) ? 0.0 : real'(meas_tail_lat_sum) / real'(meas_pkts);
  endfunction

  function real avg_head_latency();
    return (meas_pkts == 0) ? 0.0 : real'(meas_head_lat_sum) / real'(meas_pkts);
  endfunction

  // Lists up to max_show outstanding packets; returns their number.
  function int unsigned report_outstanding(int unsigned max_show);
    int unsigned shown;
    shown = 0;
    for (int unsigned k = 0; k < NumKeys; k++) begin
      foreach (exp_q[k][i]) begin
        if (shown < max_show) $display("  outstanding: %s", exp_q[k][i].sprint());
        shown++;
      end
    end
    return shown;
  endfunction

  // Drops every outstanding packet (reset of the network under traffic).
  function void flush();
    for (int unsigned k = 0; k < NumKeys; k++) exp_q[k].delete();
    outstanding      = 0;
    meas_outstanding = 0;
  endfunction

endclass
