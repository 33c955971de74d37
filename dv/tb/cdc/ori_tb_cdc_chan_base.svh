// ori_tb_cdc_chan_base: controls and counters of one channel checker that do not depend on
// the channel width, so that a test can hold channels of different widths in one array.
virtual class ori_tb_cdc_chan_base;
  localparam int unsigned MaxReports = 10;

  string           tag;
  int unsigned     errors;
  bit              trace;  // +cdc_trace: print every handshake
  // Stimulus control
  bit              src_on;  // the source offers new beats
  int unsigned     src_pct;  // percent of cycles a beat is offered
  int unsigned     dst_pct;  // percent of cycles the destination is ready
  // Reset or fence windows: no beat offered (source), no beat may appear (destination)
  bit              src_quiet;
  bit              dst_quiet;
  // Offer limit: the source starts a new beat (a new burst, for a burst source) only while
  // fewer than offer_limit have been started; the bench moves it to bound one channel's lead
  // over another, as the subordinate's buffering bounds it in the system.
  longint unsigned offer_limit;
  // Owed limit: the source starts a new beat whether or not src_on is set while fewer than
  // owed_limit have been started; the bench moves it for the AW that an AXI4 manager owes for
  // a W burst it has started ahead of that AW.
  longint unsigned owed_limit;
  longint unsigned num_offered;
  // Counters
  longint unsigned num_src_hs;  // handshakes at the source
  longint unsigned num_beats;  // handshakes at the destination
  longint unsigned num_src_stall;
  longint unsigned num_dst_stall;

  function new(string name);
    tag           = name;
    errors        = 0;
    trace         = $test$plusargs("cdc_trace");
    src_on        = 1'b0;
    src_pct       = 0;
    dst_pct       = 0;
    src_quiet     = 1'b1;
    dst_quiet     = 1'b1;
    offer_limit   = 64'hffff_ffff_ffff_ffff;
    owed_limit    = 0;
    num_offered   = 0;
    num_src_hs    = 0;
    num_beats     = 0;
    num_src_stall = 0;
    num_dst_stall = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s at %0t: %s", tag, $time, msg);
  endfunction

  // Beats handed to the source and not yet out of the destination.
  pure virtual function int unsigned outstanding();
  // A beat offered at the source and not yet taken.
  pure virtual function bit src_pending();
  // The source owes a beat it has not offered yet (a drain waits for it).
  pure virtual function bit src_owes();
  // Forgets every beat in flight (the crossing was reset).
  pure virtual function void flush();
  // dst valid, sampled now.
  pure virtual function logic dst_valid_now();
  // Starts the source and destination processes.
  pure virtual task start();
endclass
