// tb (cdc_quiesce_*): the quiesce handshake of ori_axi_cdc (edge-compute configuration), from
// the clock-domain crossing document ("ori_axi_cdc", quiesce) and the AXI network interface
// document ("Quiesce"). Rounds of random traffic on all five channels, each at new random
// endpoint and NoC clock periods (1 to 8 ns), then a request by the pin, the register bit or
// both (+qmode=pin|reg|both|mixed), held, sometimes with an endpoint reset while acknowledged
// (+ep_reset_pct), and dropped. The bench plays the network interface on the NoC side: it
// takes AW, W and AR, answers one B per AW and one R beat per AR, and raises its acknowledge
// as the interface document says (request high, nothing valid at its port, every W burst of an
// AW taken, every response written), falling in the cycle after the request falls.
// Manager-side crossing (EpIsManager = 1), checked at every endpoint or NoC edge:
//  - fence: from the first endpoint edge after the pin is sampled high, or from the fifth
//    after the register bit rises (a synchronizer and a register), ARREADY is low, AWREADY is
//    low unless the AW handshakes trail the WLAST handshakes, WREADY is low unless they lead;
//  - noc_qreq_o rises only with every request accepted before the fence valid at the NoC side
//    (AW, AR, and W beats other than those of AWs accepted through the fence): from its rise
//    the bench takes them without finding a valid low; it rises and falls within a bound;
//  - ep_qack_o rises only with the request and the interface's acknowledge high; while the
//    request and ep_qack_o are high (the endpoint may be reset) every channel of the crossing
//    is empty; ep_qack_o falls only after the interface's acknowledge has fallen (it follows
//    it down); it rises once the B and R FIFOs have emptied;
//  - dropping the request lifts the fence (AWREADY and ARREADY high again): checked after the
//    later drop, with the crossing drained by the quiesce; for a pin dropped during an endpoint
//    reset, at the edge the document gives for the lift after the reset (sources still quiet,
//    the FIFOs emptied by the reset), since the endpoint's traffic resumes after that edge and
//    may fill the AW FIFO again before the round ends;
//  - reset: noc_qreq_o is high during every reset, and from an endpoint reset while
//    acknowledged until the request is dropped after it; the acknowledge returns after it.
// Subordinate-side crossing (EpIsManager = 0): noc_qreq_o is noc_qreq_i or the synchronized
// pin, ep_qack_o the synchronized acknowledge (equal to the input once it has been stable for
// three edges of the receiving clock); traffic passes on every channel while requested.
// +qmode=rerequest (manager side): the endpoint drops the request, waits for ep_qack_o to
// fall, sends an AR and requests again at once.
// Channel beats: in order, once each, no spurious beat (ori_tb_cdc_chan).
module tb #(
    parameter bit EpIsManager = 1'b1
);
  import ori_tb_cdc_axi_pkg::*;

  localparam realtime Skew = 50ps;
  localparam int unsigned TimeoutNs = 20_000_000;
  localparam int unsigned MinPeriodPs = 1000;
  localparam int unsigned MaxPeriodPs = 8000;
  localparam int unsigned RegFenceEdges = 5;  // fence due from this endpoint edge after the bit
  localparam int unsigned BoundCycles = 8;  // rise and fall bound: this many of each period
  localparam int unsigned StableEdges = 3;  // synchronizer output equals a stable input
  // Endpoint edges from the pin reset's release to the lifted fence with no request: the side
  // reset rises at the second, the register-bit synchronizer (reset value 1) refills in two more
  // and the fence register follows at the next (clock-domain crossing document, ori_axi_cdc,
  // reset sequence and quiesce implementation).
  localparam int unsigned ResetLiftEdges = 5;
  localparam int unsigned AckWaitCycles = 20_000;
  localparam int unsigned WLeadBursts = 2;
  localparam int unsigned AwLeadBursts = 24;
  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChAr = 2;
  localparam string Name = EpIsManager ? "cdc_quiesce_mi" : "cdc_quiesce_si";

  int unsigned ep_period_ps;
  int unsigned noc_period_ps;
  logic ep_clk;
  logic noc_clk;
  logic mgr_clk;
  logic ep_rst_n;
  logic noc_rst_n;
  logic ep_qreq;
  logic ep_qack;
  logic noc_qreq_in;
  logic noc_qreq_out;
  logic noc_qack;

  ori_tb_cdc_chan #(AwW) aw_chan;
  ori_tb_cdc_wburst_chan #(WW) w_chan;
  ori_tb_cdc_chan #(BW) b_chan;
  ori_tb_cdc_chan #(ArW) ar_chan;
  ori_tb_cdc_chan #(RW) r_chan;
  ori_tb_cdc_chan_base chans[5];
  int unsigned errors;
  bit started;

  // Model state: counts since the last reset of the crossing
  int unsigned ep_hs[3];  // AW, W, AR handshakes at the endpoint side
  int unsigned ep_required[3];  // index of the last one that must be visible
  int wbal;  // AW handshakes minus WLAST handshakes
  int unsigned noc_taken[3];  // AW, W, AR handshakes at the NoC side
  int unsigned noc_wlast;
  int unsigned noc_b_sent;
  int unsigned noc_r_sent;
  int unsigned need[3];
  bit need_active;
  // Request and acknowledge history
  realtime req_active_t;  // last time a request or a pin reset was seen
  realtime req_rise_t;  // since when a request has been high (0: low)
  realtime noc_qack_fall_t;
  realtime noc_qack_rise_t;
  int unsigned reg_edges;  // endpoint edges since the register bit rose
  int unsigned noc_rst_edges;  // NoC edges since a pin reset asserted
  int unsigned reg_low_edges;  // endpoint edges since the register bit fell
  bit pin_prev;
  bit qack_prev;
  bit qo_prev;
  bit qo_must_hold;  // endpoint reset while acknowledged
  bit check_on;  // the pins are out of reset
  bit dropped_in_reset;  // the pin request fell during this round's endpoint reset
  // Coverage
  int unsigned num_rounds;
  int unsigned num_rises;
  int unsigned num_acks;
  int unsigned num_wfirst_aw;  // AW accepted through the fence (W first)
  int unsigned num_fenced_w;  // W accepted through the fence for its AW
  int unsigned num_held_ready;  // endpoint edges with a request held off
  int unsigned num_br_wait;  // endpoint edges with ack waiting for B or R
  int unsigned num_ep_resets;
  int unsigned num_reset_lifts;  // lift checks at the release of a reset the pin fell in
  int unsigned num_si_passed;  // NoC-side handshakes while requested (SI)
  int unsigned num_si_qreq_reset_low;

  ori_tb_cdc_axi_harness #(
      .EpIsManager(EpIsManager)
  ) h (
      .ep_period_ps (ep_period_ps),
      .noc_period_ps(noc_period_ps),
      .ep_clk       (ep_clk),
      .noc_clk      (noc_clk),
      .mgr_clk      (mgr_clk),
      .sub_clk      (),
      .ep_rst_n     (ep_rst_n),
      .noc_rst_n    (noc_rst_n),
      .ep_qreq      (ep_qreq),
      .ep_qack      (ep_qack),
      .noc_qreq_in  (noc_qreq_in),
      .noc_qreq_out (noc_qreq_out),
      .noc_qack     (noc_qack)
  );

  int unsigned fail_kinds[string];  // mismatches per check

  // A mismatch of check `kind`: the first three of each kind are printed, all counted.
  function automatic void fail_kind(string kind, string msg);
    errors++;
    if (!fail_kinds.exists(kind)) fail_kinds[kind] = 0;
    fail_kinds[kind]++;
    if (fail_kinds[kind] <= 3) $error("%s at %0t: %s", Name, $time, msg);
  endfunction

  function automatic void fail(string msg);
    fail_kind(msg, msg);
  endfunction

  function automatic void model_reset();
    foreach (ep_hs[c]) begin
      ep_hs[c]       = 0;
      ep_required[c] = 0;
      noc_taken[c]   = 0;
    end
    wbal        = 0;
    noc_wlast   = 0;
    noc_b_sent  = 0;
    noc_r_sent  = 0;
    need_active = 1'b0;
  endfunction

  function automatic realtime bound_time();
    return BoundCycles * (ep_period_ps + noc_period_ps) * 1ps;
  endfunction

  // The AXI manager's leads (W bursts ahead of AWs and the reverse) at the manager side; the
  // AW of every W burst started ahead of it is owed (sent also with the AW source off).
  always @(posedge mgr_clk) begin : manager_leads
    if (started) begin
      aw_chan.offer_limit = aw_chan.num_src_hs + ((w_chan.aw_lead() < AwLeadBursts) ? 1 : 0);
      aw_chan.owed_limit  = aw_chan.num_src_hs + w_chan.w_lead();
    end
  end

  // ------------------------------------------------------------------------------------------
  // Manager-side crossing: the model at the endpoint side
  // ------------------------------------------------------------------------------------------
  always @(posedge ep_clk) begin : ep_model
    bit hs       [3];
    bit wlast_hs;
    bit due;
    bit req_high;
    bit required;
    if (EpIsManager && started) begin
      hs[ChAw]      = h.mgr_req.aw_valid && h.mgr_rsp.aw_ready;
      hs[ChW]       = h.mgr_req.w_valid && h.mgr_rsp.w_ready;
      hs[ChAr]      = h.mgr_req.ar_valid && h.mgr_rsp.ar_ready;
      wlast_hs      = hs[ChW] && h.mgr_req.w.last;
      reg_edges     = noc_qreq_in ? reg_edges + 1 : 0;
      reg_low_edges = noc_qreq_in ? 0 : reg_low_edges + 1;
      due           = pin_prev || (reg_edges >= RegFenceEdges);
      // A request, or the register bit within its synchronizer delay of falling
      req_high      = pin_prev || ep_qreq || noc_qreq_in || reg_low_edges < RegFenceEdges;
      // The fence holds from the first edge after the pin resets are released.
      if (ep_rst_n && noc_rst_n && due) begin
        if (h.mgr_rsp.ar_ready !== 1'b0) fail("ARREADY high while the fence is due");
        if (wbal >= 0 && h.mgr_rsp.aw_ready !== 1'b0) begin
          fail_kind("AWREADY high while the fence is due", $sformatf(
                    "AWREADY high while the fence is due, %0d AWs lacking W", wbal));
        end
        if (wbal <= 0 && h.mgr_rsp.w_ready !== 1'b0) begin
          fail_kind("WREADY high while the fence is due", $sformatf(
                    "WREADY high while the fence is due, %0d W bursts ahead", -wbal));
        end
        if (hs[ChAw] && wbal < 0) num_wfirst_aw++;
        if (hs[ChW] && wbal > 0) num_fenced_w++;
        if (h.mgr_req.ar_valid || (h.mgr_req.aw_valid && wbal >= 0)) num_held_ready++;
      end
      foreach (hs[c]) begin
        if (hs[c]) begin
          ep_hs[c]++;
          required = 1'b1;
          if (c == ChAw && req_high && wbal < 0) required = 1'b0;
          if (c == ChW && req_high && wbal > 0) required = 1'b0;
          if (required) ep_required[c] = ep_hs[c];
        end
      end
      if (hs[ChAw] && !wlast_hs) wbal++;
      if (!hs[ChAw] && wlast_hs) wbal--;
      // Acknowledge
      if (check_on && ep_qack === 1'b1) begin
        if (!qack_prev) begin
          num_acks++;
          if (!req_high) fail("ep_qack_o rose without a request");
          if (noc_qack !== 1'b1 || $realtime - noc_qack_rise_t < ep_period_ps * 1ps) begin
            fail("ep_qack_o rose without the network interface's acknowledge");
          end
        end
        // Acknowledged (request and acknowledge high): the endpoint may be reset, so every
        // channel of the crossing is empty.
        foreach (ep_hs[c]) begin
          if ((ep_qreq || noc_qreq_in) && ep_hs[c] != noc_taken[c]) begin
            fail_kind("ep_qack_o high with a request in the crossing", $sformatf(
                      "ep_qack_o high, channel %0d: %0d accepted, %0d taken at the NoC side",
                      c,
                      ep_hs[c],
                      noc_taken[c]
                      ));
          end
        end
        if ((ep_qreq || noc_qreq_in) && (h.mgr_rsp.b_valid || h.mgr_rsp.r_valid ||
            b_chan.outstanding() != 0 || r_chan.outstanding() != 0)) begin
          fail_kind("ep_qack_o high with a response in the crossing", $sformatf(
                    "ep_qack_o high with %0d B and %0d R beats in the crossing",
                    b_chan.outstanding(),
                    r_chan.outstanding()
                    ));
        end
      end else if (check_on && ep_qack === 1'b0 && qack_prev) begin
        if (noc_qack !== 1'b0) fail("ep_qack_o fell before the network interface's acknowledge");
      end else if (check_on && ep_qack === 1'b0 && noc_qack === 1'b1 && req_high &&
                   (h.mgr_rsp.b_valid || h.mgr_rsp.r_valid)) begin
        num_br_wait++;
      end
      if (check_on && $isunknown(ep_qack)) fail("ep_qack_o unknown");
      qack_prev = (ep_qack === 1'b1);
      pin_prev  = ep_qreq;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Manager-side crossing: the model at the NoC side and the network interface it plays
  // ------------------------------------------------------------------------------------------
  always @(posedge noc_clk) begin : noc_model
    bit      hs      [3];
    bit      valid   [3];
    bit      qo;
    bit      idle;
    bit      b_hs;
    bit      r_hs;
    bit      visible;
    realtime now;
    if (EpIsManager && started) begin
      now           = $realtime;
      qo            = (noc_qreq_out === 1'b1);
      valid[ChAw]   = h.sub_req.aw_valid;
      valid[ChW]    = h.sub_req.w_valid;
      valid[ChAr]   = h.sub_req.ar_valid;
      hs[ChAw]      = h.sub_req.aw_valid && h.sub_rsp.aw_ready;
      hs[ChW]       = h.sub_req.w_valid && h.sub_rsp.w_ready;
      hs[ChAr]      = h.sub_req.ar_valid && h.sub_rsp.ar_ready;
      b_hs          = h.sub_rsp.b_valid && h.sub_req.b_ready;
      r_hs          = h.sub_rsp.r_valid && h.sub_req.r_ready;
      // An asynchronous reset acts at once in hardware; from a random initial state the
      // simulation sees it from the first clock edge in reset.
      noc_rst_edges = (ep_rst_n && noc_rst_n) ? 0 : noc_rst_edges + 1;
      if (!(ep_rst_n && noc_rst_n)) begin
        req_active_t = now;
        if (!qo && noc_rst_edges > 1) fail("noc_qreq_o low during a reset");
      end
      if (ep_qreq || noc_qreq_in) begin
        req_active_t = now;
        if (req_rise_t == 0) req_rise_t = now;
      end else begin
        req_rise_t = 0;
      end
      if (qo && now - req_active_t > bound_time()) begin
        fail_kind("noc_qreq_o high after the request fell", $sformatf(
                  "noc_qreq_o high %0t after the request fell", now - req_active_t));
      end
      if (!qo && req_rise_t != 0 && now - req_rise_t > bound_time()) begin
        fail_kind("noc_qreq_o low after the request rose", $sformatf(
                  "noc_qreq_o low %0t after the request rose", now - req_rise_t));
        req_rise_t = now;
      end
      if (qo_must_hold && !qo) begin
        fail("noc_qreq_o fell after an endpoint reset while acknowledged, request not dropped");
        qo_must_hold = 1'b0;
      end
      // Visibility: from the rise, every request accepted before the fence is valid here.
      if (qo && !qo_prev && check_on) begin
        num_rises++;
        need        = ep_required;
        need_active = 1'b1;
      end
      if (!qo) need_active = 1'b0;
      if (need_active) begin
        visible = 1'b1;
        foreach (need[c]) begin
          if (noc_taken[c] < need[c] && !valid[c]) begin
            fail_kind("noc_qreq_o high with a request not visible", $sformatf(
                      "noc_qreq_o high, channel %0d entry %0d of %0d before the fence %s",
                      c,
                      noc_taken[c] + 1,
                      need[c],
                      "not valid at the NoC side"
                      ));
            need_active = 1'b0;
          end
          if (noc_taken[c] + (hs[c] ? 1 : 0) < need[c]) visible = 1'b0;
        end
        if (visible) need_active = 1'b0;
      end
      foreach (hs[c]) if (hs[c]) noc_taken[c]++;
      if (hs[ChW] && h.sub_req.w.last) noc_wlast++;
      if (b_hs) noc_b_sent++;
      if (r_hs) noc_r_sent++;
      // The network interface: one B per AW, one R beat per AR, written before its
      // acknowledge; the acknowledge once nothing is valid, outstanding or buffered.
      b_chan.offer_limit = b_chan.num_offered +
          ((noc_taken[ChAw] > noc_b_sent + ((b_chan.src_pending() && !b_hs) ? 1 : 0)) ? 1 : 0);
      r_chan.offer_limit = r_chan.num_offered +
          ((noc_taken[ChAr] > noc_r_sent + ((r_chan.src_pending() && !r_hs) ? 1 : 0)) ? 1 : 0);
      idle = !valid[ChAw] && !valid[ChW] && !valid[ChAr] && noc_wlast == noc_taken[ChAw] &&
          noc_b_sent == noc_taken[ChAw] && noc_r_sent == noc_taken[ChAr] &&
          !(b_chan.src_pending() && !b_hs) && !(r_chan.src_pending() && !r_hs);
      qo_prev = qo;
      #(Skew);
      if (!qo) begin
        if (noc_qack) noc_qack_fall_t = $realtime;
        noc_qack = 1'b0;
      end else if (idle && !noc_qack) begin
        noc_qack        = 1'b1;
        noc_qack_rise_t = $realtime;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Subordinate-side crossing: request and acknowledge through synchronizers
  // ------------------------------------------------------------------------------------------
  bit          si_pin_hist                                                    [StableEdges];
  bit          si_qack_hist                                                   [StableEdges];
  int unsigned si_noc_live;  // NoC edges since both resets were last released
  int unsigned si_ep_live;
  int unsigned si_ack_delay;

  always @(posedge noc_clk) begin : si_noc_model
    bit stable;
    bit qo;
    if (!EpIsManager && started) begin
      qo          = (noc_qreq_out === 1'b1);
      si_noc_live = (ep_rst_n && noc_rst_n) ? si_noc_live + 1 : 0;
      if (si_noc_live > StableEdges + 2) begin
        stable = 1'b1;
        foreach (si_pin_hist[i]) if (si_pin_hist[i] != si_pin_hist[0]) stable = 1'b0;
        if (noc_qreq_in && !qo) fail("noc_qreq_o low with the register request high");
        if (!noc_qreq_in && stable && qo != si_pin_hist[0]) begin
          fail_kind("noc_qreq_o not the synchronized pin", $sformatf(
                    "noc_qreq_o %0d, the pin stable at %0d", qo, si_pin_hist[0]));
        end
        if (qo && (h.mgr_req.aw_valid && h.mgr_rsp.aw_ready || h.mgr_req.ar_valid &&
                   h.mgr_rsp.ar_ready || h.mgr_req.w_valid && h.mgr_rsp.w_ready)) begin
          num_si_passed++;
        end
      end else if (!ep_rst_n && si_pin_hist[0] && !qo) begin
        num_si_qreq_reset_low++;
      end
      for (int i = StableEdges - 1; i > 0; i--) si_pin_hist[i] = si_pin_hist[i-1];
      si_pin_hist[0] = ep_qreq;
      // The subordinate interface: acknowledge a few cycles after the request, down in the
      // cycle after it falls.
      #(Skew);
      if (!qo) begin
        noc_qack     = 1'b0;
        si_ack_delay = $urandom_range(40, 1);
      end else if (si_ack_delay > 0) begin
        si_ack_delay--;
      end else begin
        noc_qack = 1'b1;
      end
    end
  end

  always @(posedge ep_clk) begin : si_ep_model
    bit stable;
    if (!EpIsManager && started) begin
      si_ep_live = (ep_rst_n && noc_rst_n) ? si_ep_live + 1 : 0;
      if (si_ep_live > StableEdges + 2) begin
        stable = 1'b1;
        foreach (si_qack_hist[i]) if (si_qack_hist[i] != si_qack_hist[0]) stable = 1'b0;
        if (stable && ep_qack !== si_qack_hist[0]) begin
          fail_kind("ep_qack_o not the synchronized acknowledge", $sformatf(
                    "ep_qack_o %b, the acknowledge stable at %0d", ep_qack, si_qack_hist[0]));
        end
      end
      if (ep_qack === 1'b1 && !qack_prev) num_acks++;
      qack_prev = (ep_qack === 1'b1);
      for (int i = StableEdges - 1; i > 0; i--) si_qack_hist[i] = si_qack_hist[i-1];
      si_qack_hist[0] = noc_qack;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------------------------------
  initial begin : test
    string       qmode;
    int unsigned rounds;
    int unsigned ep_reset_pct;
    bit          finished;

    if (!$value$plusargs("qmode=%s", qmode)) qmode = "mixed";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("ep_reset_pct=%d", ep_reset_pct)) ep_reset_pct = 0;
    errors           = 0;
    started          = 1'b0;
    finished         = 1'b0;
    ep_period_ps     = 2500;
    noc_period_ps    = 2000;
    ep_qreq          = 1'b0;
    noc_qreq_in      = 1'b0;
    noc_qack         = 1'b0;
    qo_must_hold     = 1'b0;
    dropped_in_reset = 1'b0;
    check_on         = 1'b0;
    pin_prev         = 1'b0;
    qack_prev        = 1'b0;
    qo_prev          = 1'b1;
    reg_edges        = 0;
    noc_rst_edges    = 0;
    reg_low_edges    = RegFenceEdges;
    req_active_t     = 0;
    req_rise_t       = 0;
    noc_qack_rise_t  = 0;
    noc_qack_fall_t  = 0;
    si_noc_live      = 0;
    si_ep_live       = 0;
    si_ack_delay     = 0;
    foreach (si_pin_hist[i]) si_pin_hist[i] = 1'b0;
    foreach (si_qack_hist[i]) si_qack_hist[i] = 1'b0;
    model_reset();
    aw_chan  = new(h.aw_if, {Name, "_aw"});
    w_chan   = new(h.w_if, {Name, "_w"}, aw_chan, WLastMask, WLeadBursts);
    b_chan   = new(h.b_if, {Name, "_b"});
    ar_chan  = new(h.ar_if, {Name, "_ar"});
    r_chan   = new(h.r_if, {Name, "_r"});
    chans[0] = aw_chan;
    chans[1] = w_chan;
    chans[2] = b_chan;
    chans[3] = ar_chan;
    chans[4] = r_chan;

    fork
      begin
        // Power-up: both pins fall before the first clock edge.
        ep_rst_n  = 1'b1;
        noc_rst_n = 1'b1;
        #1ps;
        ep_rst_n  = 1'b0;
        noc_rst_n = 1'b0;
        foreach (chans[i]) chans[i].start();
        started = 1'b1;
        repeat (5) @(posedge ep_clk);
        #((1 + $urandom_range(ep_period_ps)) * 1ps);
        ep_rst_n = 1'b1;
        #((1 + $urandom_range(noc_period_ps)) * 1ps);
        noc_rst_n = 1'b1;
        repeat (10) @(posedge ep_clk);
        check_on = 1'b1;
        resume();
        for (int unsigned r = 0; r < rounds; r++) begin
          if (qmode == "rerequest") rerequest_round();
          else quiesce_round(qmode, ep_reset_pct);
          num_rounds++;
        end
        drain();
        finished = 1'b1;
      end
      begin
        #(TimeoutNs * 1ns);
        fail($sformatf("watchdog: not finished within %0d ns", TimeoutNs));
      end
    join_any

    foreach (chans[i]) begin
      $display("INFO %s: %0d beats, %0d source stalls, %0d sink stalls", chans[i].tag,
               chans[i].num_beats, chans[i].num_src_stall, chans[i].num_dst_stall);
      errors += chans[i].errors;
    end
    $display("INFO %s: %0d rounds, %0d noc_qreq_o rises, %0d acknowledges", Name, num_rounds,
             num_rises, num_acks);
    if (EpIsManager) begin
      $display("INFO %s: %0d AWs through the fence (W first), %0d W beats through the fence,",
               Name, num_wfirst_aw, num_fenced_w);
      $display("INFO %s: %0d edges with a request held off, %0d with the ack waiting for B or R",
               Name, num_held_ready, num_br_wait);
      if (num_held_ready == 0) fail("cover: no request held off by the fence");
      if (qmode != "rerequest") begin
        if (num_fenced_w == 0) fail("cover: no W beat accepted through the fence");
        if (qmode == "mixed" && num_wfirst_aw == 0) fail("cover: no AW through the fence");
        if (qmode == "mixed" && num_br_wait == 0) fail("cover: no acknowledge waiting for B, R");
      end
    end else begin
      $display("INFO %s: %0d handshakes at the NoC side while requested", Name, num_si_passed);
      if (num_si_passed == 0) fail("cover: no traffic while requested");
      if (num_ep_resets > 0) begin
        $display("INFO %s: %0d NoC edges with noc_qreq_o low during an endpoint reset, %s", Name,
                 num_si_qreq_reset_low, "the pin request high");
      end
    end
    $display("INFO %s: %0d endpoint resets while acknowledged", Name, num_ep_resets);
    if (EpIsManager) begin
      $display("INFO %s: %0d fence lifts checked at the release of a reset the pin fell in", Name,
               num_reset_lifts);
      if (qmode == "mixed" && ep_reset_pct > 0 && num_reset_lifts == 0)
        fail("cover: no fence lift checked at the release of a reset the pin fell in");
    end
    if (ep_reset_pct > 0 && num_ep_resets == 0) fail("cover: no endpoint reset");
    if (num_acks < num_rounds) fail("fewer acknowledges than rounds");
    foreach (fail_kinds[k]) $display("INFO %s: %0d mismatches: %s", Name, fail_kinds[k], k);
    if (!finished) errors++;
    ori_tb_util_pkg::ori_tb_finish(errors);
  end

  // Sources and sinks on, destinations checked for spurious beats again.
  task automatic resume();
    foreach (chans[i]) begin
      chans[i].src_quiet = 1'b0;
      chans[i].dst_quiet = 1'b0;
    end
  endtask

  task automatic random_traffic();
    foreach (chans[i]) begin
      chans[i].src_on  = 1'b1;
      chans[i].src_pct = 10 + 10 * $urandom_range(9);
      chans[i].dst_pct = 10 + 10 * $urandom_range(9);
    end
    // Now and then a manager that sends W well before AW
    if ($urandom_range(3) == 0) begin
      aw_chan.src_pct = 5;
      w_chan.src_pct  = 100;
    end
  endtask

  task automatic drain();
    int unsigned waited;
    bit          busy;
    foreach (chans[i]) begin
      chans[i].src_on  = 1'b0;
      chans[i].dst_pct = 100;
    end
    waited = 0;
    do begin
      @(posedge ep_clk);
      waited++;
      busy = 1'b0;
      foreach (chans[i]) begin
        if (chans[i].src_pending() || chans[i].src_owes() || chans[i].outstanding() != 0) begin
          busy = 1'b1;
        end
      end
    end while (busy && waited < 4000);
    if (busy) fail("drain: beats not delivered");
  endtask

  // Endpoint and NoC clock periods for the next round: even picoseconds, 1 to 8 ns.
  task automatic new_clocks();
    ep_period_ps  = 2 * $urandom_range(MaxPeriodPs / 2, MinPeriodPs / 2);
    noc_period_ps = 2 * $urandom_range(MaxPeriodPs / 2, MinPeriodPs / 2);
    $display("INFO %s round %0d: endpoint %0d ps, NoC %0d ps", Name, num_rounds, ep_period_ps,
             noc_period_ps);
    repeat (4) @(posedge ep_clk);
    repeat (4) @(posedge noc_clk);
  endtask

  task automatic set_pin(bit v);
    @(posedge ep_clk);
    #(Skew);
    ep_qreq = v;
  endtask

  task automatic set_reg(bit v);
    @(posedge noc_clk);
    #(Skew);
    noc_qreq_in = v;
  endtask

  task automatic wait_ep_qack(bit v, string what);
    int unsigned waited;
    waited = 0;
    while (ep_qack !== v && waited < AckWaitCycles) begin
      @(posedge ep_clk);
      waited++;
    end
    if (ep_qack !== v) fail($sformatf("ep_qack_o not %0d %s", v, what));
  endtask

  // One quiesce: traffic, request, acknowledge, optional endpoint reset, drop, lift.
  task automatic quiesce_round(string qmode, int unsigned ep_reset_pct);
    string kind;
    bit    stall_br;
    bit    use_pin;
    bit    use_reg;
    kind = qmode;
    if (qmode == "mixed") begin
      case ($urandom_range(
          2
      ))
        0:       kind = "pin";
        1:       kind = "reg";
        default: kind = "both";
      endcase
    end
    use_pin = (kind == "pin" || kind == "both");
    use_reg = (kind == "reg" || kind == "both");
    new_clocks();
    random_traffic();
    repeat ($urandom_range(300, 20)) @(posedge ep_clk);
    // Request, while the manager keeps offering; sometimes with the B and R sinks stalled.
    stall_br = ($urandom_range(2) == 0);
    if (stall_br) begin
      b_chan.dst_pct = 0;
      r_chan.dst_pct = 0;
    end
    if (use_pin && use_reg) begin
      fork
        set_pin(1'b1);
        begin
          repeat ($urandom_range(10)) @(posedge noc_clk);
          set_reg(1'b1);
        end
      join
    end else if (use_pin) begin
      set_pin(1'b1);
    end else begin
      set_reg(1'b1);
    end
    if (stall_br) begin
      if (EpIsManager) begin
        // The interface acknowledges unless the stalled B FIFO holds its responses back.
        for (int unsigned i = 0; i < 400 && noc_qack !== 1'b1; i++) @(posedge ep_clk);
        repeat ($urandom_range(60, 5)) @(posedge ep_clk);
        if (ep_qack !== 1'b0 && (b_chan.outstanding() != 0 || r_chan.outstanding() != 0)) begin
          fail("ep_qack_o high with the B and R sinks stalled and beats in the crossing");
        end
      end
      b_chan.dst_pct = 10 + 10 * $urandom_range(9);
      r_chan.dst_pct = 10 + 10 * $urandom_range(9);
    end
    wait_ep_qack(1'b1, "after the request");
    repeat ($urandom_range(100)) @(posedge ep_clk);
    dropped_in_reset = 1'b0;
    if ($urandom_range(99) < ep_reset_pct) ep_reset_while_acknowledged(use_pin, use_reg);
    // Drop, in a random order when both requested.
    if (use_pin && use_reg && $urandom_range(1)) begin
      set_reg(1'b0);
      repeat ($urandom_range(10)) @(posedge ep_clk);
      set_pin(1'b0);
    end else if (use_pin && use_reg) begin
      set_pin(1'b0);
      repeat ($urandom_range(10)) @(posedge ep_clk);
      set_reg(1'b0);
    end else if (use_pin) begin
      set_pin(1'b0);
    end else begin
      set_reg(1'b0);
    end
    qo_must_hold = 1'b0;
    // A pin dropped during the endpoint reset was checked at the reset's release; the drop
    // above changes nothing then, and the traffic since may have filled a FIFO.
    if (EpIsManager && !dropped_in_reset) check_lift();
    wait_ep_qack(1'b0, "after the request fell");
  endtask

  // Dropping the request lifts the fence: with the crossing drained by the quiesce, AWREADY
  // and ARREADY are high within the fence bound after the later drop.
  task automatic check_lift();
    repeat (RegFenceEdges + 1) @(posedge ep_clk);
    #(Skew);
    if (h.mgr_rsp.ar_ready !== 1'b1) fail("ARREADY low after the request was dropped");
    if (h.mgr_rsp.aw_ready !== 1'b1) fail("AWREADY low after the request was dropped");
  endtask

  // Endpoint reset while acknowledged: the endpoint's sources and sinks go quiet, the pin
  // stays up or falls during the reset; the crossing's channels are empty, nothing is lost.
  task automatic ep_reset_while_acknowledged(bit use_pin, bit use_reg);
    bit drop_pin;
    num_ep_resets++;
    #((1 + $urandom_range(ep_period_ps)) * 1ps);
    if (EpIsManager) qo_must_hold = 1'b1;
    ep_rst_n = 1'b0;
    check_on = 1'b0;
    foreach (chans[i]) begin
      chans[i].src_quiet = 1'b1;
      chans[i].dst_quiet = 1'b1;
      chans[i].flush();
    end
    model_reset();
    drop_pin = use_pin && !use_reg && $urandom_range(1);
    repeat ($urandom_range(12, 4)) @(posedge ep_clk);
    if (drop_pin) ep_qreq = 1'b0;
    #((1 + $urandom_range(ep_period_ps)) * 1ps);
    ep_rst_n = 1'b1;
    if (drop_pin) qo_must_hold = 1'b0;
    dropped_in_reset = drop_pin;
    repeat (ResetLiftEdges) @(posedge ep_clk);
    // The request fell during the reset: the fence is lifted, the FIFOs are empty.
    if (EpIsManager && drop_pin) begin
      #(Skew);
      num_reset_lifts++;
      if (h.mgr_rsp.ar_ready !== 1'b1) fail("ARREADY low after the reset, the request dropped");
      if (h.mgr_rsp.aw_ready !== 1'b1) fail("AWREADY low after the reset, the request dropped");
    end
    repeat (StableEdges + 3 - ResetLiftEdges) @(posedge ep_clk);
    qack_prev = (ep_qack === 1'b1);
    check_on  = 1'b1;
    resume();
    if (!drop_pin) wait_ep_qack(1'b1, "again after the endpoint reset");
    repeat ($urandom_range(50)) @(posedge ep_clk);
  endtask

  // The endpoint drops the request, waits for ep_qack_o to fall, sends an AR and requests
  // again at once; the acknowledge must not return before that AR has crossed.
  task automatic rerequest_round();
    new_clocks();
    random_traffic();
    repeat ($urandom_range(200, 20)) @(posedge ep_clk);
    set_pin(1'b1);
    wait_ep_qack(1'b1, "after the request");
    // The endpoint's request sources stop starting new requests; the network interface keeps
    // answering (B and R), so that the AR sent below can complete and the second request be
    // acknowledged. What the manager owes it still sends: the W bursts of accepted AWs, and the
    // AW of a W burst started ahead of it (held at the fence until the drop, and taken through
    // the second request's fence as the crossing document allows).
    aw_chan.src_on = 1'b0;
    w_chan.src_on  = 1'b0;
    ar_chan.src_on = 1'b0;
    repeat ($urandom_range(40, 10)) @(posedge ep_clk);
    ar_chan.src_on  = 1'b1;
    ar_chan.src_pct = 100;
    set_pin(1'b0);
    while (ep_qack !== 1'b0) @(posedge ep_clk);
    @(posedge ep_clk);
    #(Skew);
    ep_qreq        = 1'b1;
    ar_chan.src_on = 1'b0;
    wait_ep_qack(1'b1, "after the second request");
    repeat ($urandom_range(40, 10)) @(posedge ep_clk);
    set_pin(1'b0);
    wait_ep_qack(1'b0, "after the second request fell");
  endtask
endmodule
