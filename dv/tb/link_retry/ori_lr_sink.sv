// ori_lr_sink: the receiver's VC buffers in the link-pair bench, with the credit behaviour of
// a real buffer: an accepted flit (acc_o, and not discarded) is written into its VC's buffer
// at the end of its arrival cycle and leaves after a random hold of min..max cycles (and
// after the flit before it), one flit per VC and cycle; each departure is a credit due
// (leave_i) in that cycle. A discard (disc_i) is selected per cycle and VC with disc_pct and
// applies to an accepted flit of that VC in the same cycle (its credit falls due at once).
// A write into a full buffer is an error: the sender broke flow control.
class ori_lr_sink;
  int unsigned     depth;
  int unsigned     min_hold;
  int unsigned     max_hold;
  int unsigned     disc_pct;
  longint unsigned leave_at [NumVc] [$];
  longint unsigned written  [NumVc];
  longint unsigned left     [NumVc];
  longint unsigned discarded[NumVc];
  int              errors;

  function new(int unsigned buf_depth);
    this.depth    = buf_depth;
    this.min_hold = 0;
    this.max_hold = 0;
    this.disc_pct = 0;
    this.errors   = 0;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NumVc; v++) begin
      leave_at[v].delete();
      written[v]   = 0;
      left[v]      = 0;
      discarded[v] = 0;
    end
  endfunction

  function void set_hold(int unsigned lo, int unsigned hi);
    min_hold = lo;
    max_hold = (hi < lo) ? lo : hi;
  endfunction

  function int unsigned occupancy(int unsigned v);
    return leave_at[v].size();
  endfunction

  function bit empty();
    for (int v = 0; v < NumVc; v++) if (leave_at[v].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // A flit accepted in cycle cyc and kept: it may leave from cyc + 1 + hold.
  function void write(int unsigned v, longint unsigned cyc);
    longint unsigned t;
    if (leave_at[v].size() >= depth) begin
      $error("sink VC %0d cycle %0d: flit accepted into a full buffer", v, cyc);
      errors++;
      return;
    end
    t = cyc + 1 + longint'($urandom_range(max_hold, min_hold));
    if (leave_at[v].size() != 0 && leave_at[v][$] >= t) t = leave_at[v][$] + 1;
    leave_at[v].push_back(t);
    written[v]++;
  endfunction

  function void note_discard(int unsigned v);
    discarded[v]++;
  endfunction

  // Departures of cycle cyc.
  function logic [NumVc-1:0] leave(longint unsigned cyc);
    logic [NumVc-1:0] l;
    l = '0;
    for (int v = 0; v < NumVc; v++) begin
      if (leave_at[v].size() != 0 && leave_at[v][0] <= cyc) begin
        void'(leave_at[v].pop_front());
        l[v] = 1'b1;
        left[v]++;
      end
    end
    return l;
  endfunction

  function logic [NumVc-1:0] disc_select();
    logic [NumVc-1:0] d;
    for (int v = 0; v < NumVc; v++) d[v] = ($urandom_range(99) < disc_pct);
    return d;
  endfunction

endclass
