// ori_tb_cdc_wburst_chan: the W channel of an AXI4 manager through a clock crossing, paired
// with its AW channel (aw). Beats come in bursts of 1 to MaxBurstBeats beats, WLAST on the
// last (the bit set in last_mask of the flat payload). As an AXI4 manager must, the source
// sends one burst for every AW handshake, also with src_on clear; it may start up to
// lead_bursts bursts ahead of their AWs. aw_lead() (AW handshakes ahead of the W bursts
// completed) lets the bench bound the AW lead in turn, and w_lead() (W bursts started ahead of
// the AW handshakes) gives the AWs that the manager owes, also with the AW source off. Counts
// restart at a flush (reset).
class ori_tb_cdc_wburst_chan #(
    int unsigned Width = 8
) extends ori_tb_cdc_chan #(Width);
  typedef logic [Width-1:0] beat_t;

  ori_tb_cdc_chan_base aw;
  beat_t               last_mask;
  int unsigned         lead_bursts;
  int unsigned         beats_left;  // beats of the current burst not yet offered
  longint unsigned     bursts_done;  // WLAST handshakes at the source
  longint unsigned     aw_base;  // AW handshakes at the last flush
  longint unsigned     w_base;  // bursts at the last flush

  function new(virtual ori_tb_cdc_chan_if #(Width) bench_if, string name,
               ori_tb_cdc_chan_base aw_chan, beat_t mask, int unsigned lead);
    super.new(bench_if, name);
    aw          = aw_chan;
    last_mask   = mask;
    lead_bursts = lead;
    beats_left  = 0;
    bursts_done = 0;
    aw_base     = 0;
    w_base      = 0;
  endfunction

  function longint unsigned aw_count();
    return aw.num_src_hs - aw_base;
  endfunction

  function longint unsigned bursts_started();
    return num_offered - w_base;
  endfunction

  // AW handshakes ahead of the W bursts completed since the last flush (0 if W leads).
  function longint unsigned aw_lead();
    return (aw_count() > bursts_done - w_base) ? aw_count() - (bursts_done - w_base) : 0;
  endfunction

  // W bursts started ahead of the AW handshakes since the last flush (0 if AW leads): the
  // manager owes an AW for each.
  function longint unsigned w_lead();
    return (bursts_started() > aw_count()) ? bursts_started() - aw_count() : 0;
  endfunction

  virtual function bit may_offer();
    return beats_left > 0 || bursts_started() < aw_count() + lead_bursts;
  endfunction

  virtual function bit must_offer();
    return beats_left > 0 || bursts_started() < aw_count();
  endfunction

  // num_offered counts bursts started.
  virtual function beat_t new_beat();
    beat_t beat;
    beat = super.new_beat();
    if (beats_left == 0) beats_left = $urandom_range(ori_pkg::MaxBurstBeats, 1);
    else num_offered--;
    beats_left--;
    beat = (beats_left == 0) ? (beat | last_mask) : (beat & ~last_mask);
    return beat;
  endfunction

  virtual function void src_taken(beat_t beat);
    if ((beat & last_mask) != 0) bursts_done++;
  endfunction

  // The source was reset: a burst partly offered is abandoned, the pairing starts again.
  virtual function void flush();
    super.flush();
    beats_left  = 0;
    num_offered = bursts_done;
    w_base      = bursts_done;
    aw_base     = aw.num_src_hs;
  endfunction
endclass
