// ori_lr_prelink_test (+test=prelink, +cycles=N for the random phase, default 20000): errors
// that enter the link (link document, "Errors that enter the link"; reliability document,
// injection site before the replay buffer). The bench damages a granted flit before the sender
// (it is offered on nxt_flit_i with the damage, so the replay buffer holds it); every cycle is
// checked against the reference model and every accepted flit by the scoreboard (a damaged
// codeword accepted only as offered). Phases, each with its expected totals:
//   1. every two-bit header damage (each pair of header codeword bits) before the sender:
//      accepted as case 4b, no link event, retry or replayed flit;
//   2. every two-bit payload damage before the sender: accepted as case 4e, likewise;
//   3. every one-bit damage before the sender (header and payload): not marked, corrected
//      downstream, no retry;
//   4. poisoned packets whose payload was damaged upstream (two bits, before the sender):
//      case 4e, no link event;
//   5. poisoned packets with a two-bit payload flip on the wire (first sending): case 4d,
//      accepted with one LinkErrPl each and no NACK, no retry;
//   6. a two-bit payload damage before the sender and a two-bit header flip on the wire of the
//      same flit's first sending: LinkErrHdr and one retry each (a link error), the replay
//      accepted as case 4e;
//   7. a two-bit header damage before the sender and a two-bit payload flip on the wire of the
//      same flit: case 4b, no link event, no retry;
//   8. link errors are still replayed: two-bit header and payload flips on the wire of flits
//      offered clean: one LinkErrHdr or LinkErrPl and one retry each;
//   9. every granted flit damaged before the sender (two bits) for 2,000 cycles: no link
//      event, no retry, the link never failed;
//  10. random: 5 % of the flits damaged before the sender (one or two bits), 10 % of the
//      packets poisoned, random wire flips on both directions (3 % of cycles each), then a
//      reset under traffic and more of the same: every cycle as the model predicts.
class ori_lr_prelink_test extends ori_lr_test;

  longint unsigned m_hdr_pre;
  longint unsigned m_pl_pre;
  longint unsigned m_pl_poison;
  longint unsigned m_fail_cycles;

  function new(ori_lr_env environment, string test_name);
    super.new(environment, test_name);
  endfunction

  function void mark_all();
    mark();
    m_hdr_pre     = env.sb.acc_hdr_pre;
    m_pl_pre      = env.sb.acc_pl_pre;
    m_pl_poison   = env.sb.acc_pl_poison;
    m_fail_cycles = env.d_fail_cycles;
  endfunction

  // The totals of a phase: accepted cases 4b, 4e, 4d (scoreboard), receiver events
  // LinkErrHdr and LinkErrPl, retries; no control, sequence or sender event; never failed.
  function void expect_phase(string what, longint unsigned hdr_pre, longint unsigned pl_pre,
                             longint unsigned pl_poison, longint unsigned ev_hdr,
                             longint unsigned ev_pl, longint unsigned retries);
    expect_delta({what, ": accepted as 4b"}, env.sb.acc_hdr_pre - m_hdr_pre, hdr_pre);
    expect_delta({what, ": accepted as 4e"}, env.sb.acc_pl_pre - m_pl_pre, pl_pre);
    expect_delta({what, ": accepted as 4d"}, env.sb.acc_pl_poison - m_pl_poison, pl_poison);
    expect_delta({what, ": LinkErrHdr"}, rx_delta(ori_pkg::LinkErrHdr), ev_hdr);
    expect_delta({what, ": LinkErrPl"}, rx_delta(ori_pkg::LinkErrPl), ev_pl);
    expect_delta({what, ": LinkErrCtrl + LinkErrSeq"}, rx_delta(1) + rx_delta(2), 0);
    expect_delta({what, ": sender events"}, tx_delta(5) + tx_delta(6), 0);
    expect_delta({what, ": retries"}, env.d_retry - m_retry, retries);
    if (retries == 0) expect_delta({what, ": replayed flits"}, env.d_replay - m_replay, 0);
    expect_delta({what, ": cycles with the link failed"}, env.d_fail_cycles - m_fail_cycles, 0);
    $display("RESULT %s %s: 4b %0d 4e %0d 4d %0d, LinkErrHdr %0d LinkErrPl %0d, %0d retries", name,
             what, env.sb.acc_hdr_pre - m_hdr_pre, env.sb.acc_pl_pre - m_pl_pre,
             env.sb.acc_pl_poison - m_pl_poison, rx_delta(ori_pkg::LinkErrHdr), rx_delta(
             ori_pkg::LinkErrPl), env.d_retry - m_retry);
  endfunction

  task pairs(int where, int unsigned width, output int unsigned n);
    ori_lr_inj_req r;
    n = 0;
    for (int unsigned a = 0; a < width; a++) begin
      for (int unsigned b = a + 1; b < width; b++) begin
        r = new(where, LrAny, two_bits(a, b));
        inject(r);
        env.wait_cycles(6);
        n++;
      end
    end
  endtask

  // A damage before the sender, then a wire flip of the same flit's first sending.
  task both(int pre_where, ori_tb_flit_pkg::cw_vec_t pre_mask, int wire_where,
            ori_tb_flit_pkg::cw_vec_t wire_mask);
    ori_lr_inj_req p;
    ori_lr_inj_req w;
    p = new(pre_where, LrAny, pre_mask);
    w = new(wire_where, LrFlitPre, wire_mask);
    env.inj.add(p);
    inject(w);
    env.wait_cycles(12);
  endtask

  function ori_tb_flit_pkg::cw_vec_t rand_two(int unsigned width);
    int unsigned a;
    int unsigned b;
    a = $urandom_range(width - 1);
    do b = $urandom_range(width - 1); while (b == a);
    return two_bits(a, b);
  endfunction

  virtual task body();
    ori_lr_inj_req r;
    int unsigned   n;
    int unsigned   n2;
    int            cycles;
    env.src.auto_pct = 40;
    env.snk.set_hold(0, 1);
    // 1, 2
    mark_all();
    pairs(LrPreHdr, env.c.hdr_cw_w, n);
    env.drain(5000, {name, " header damage before the sender"});
    expect_phase("two-bit header before the link", n, 0, 0, 0, 0, 0);
    mark_all();
    pairs(LrPrePl, env.c.pl_cw_w, n);
    env.drain(5000, {name, " payload damage before the sender"});
    expect_phase("two-bit payload before the link", 0, n, 0, 0, 0, 0);
    // 3
    mark_all();
    for (int unsigned b = 0; b < env.c.hdr_cw_w; b++) begin
      r = new(LrPreHdr, LrAny, bit_mask(b));
      inject(r);
      env.wait_cycles(4);
    end
    for (int unsigned b = 0; b < env.c.pl_cw_w; b++) begin
      r = new(LrPrePl, LrAny, bit_mask(b));
      inject(r);
      env.wait_cycles(4);
    end
    env.drain(5000, {name, " one-bit damage before the sender"});
    expect_phase("one-bit before the link", 0, 0, 0, 0, 0, 0);
    expect_delta("one-bit before the link: corrected", env.sb.corrected - m_corr,
                 env.c.hdr_cw_w + env.c.pl_cw_w);
    // 4, 5: poisoned packets only (the queues are drained before the switch)
    env.src.poison_pct = 100;
    mark_all();
    for (int i = 0; i < 40; i++) begin
      r = new(LrPrePl, LrAny, rand_two(env.c.pl_cw_w));
      inject(r);
      env.wait_cycles(6);
    end
    env.drain(5000, {name, " poisoned, payload damaged upstream"});
    expect_phase("poisoned, payload before the link", 0, 40, 0, 0, 0, 0);
    mark_all();
    for (int i = 0; i < 40; i++) begin
      r = new(LrWirePl, LrFlitNew, rand_two(env.c.pl_cw_w));
      inject(r);
      env.wait_cycles(6);
    end
    env.drain(5000, {name, " poisoned, payload link error"});
    expect_phase("poisoned, payload link error", 0, 0, 40, 0, 40, 0);
    env.drain(5000, {name, " before unpoisoned traffic"});
    env.src.poison_pct = 0;
    env.drain(5000, {name, " unpoisoned traffic"});
    // 6, 7
    mark_all();
    for (int i = 0; i < 20; i++) begin
      both(LrPrePl, rand_two(env.c.pl_cw_w), LrWireHdr, rand_two(env.c.hdr_cw_w));
    end
    env.drain(5000, {name, " payload before the link, header on the link"});
    expect_phase("payload before the link, header on the link", 0, 20, 0, 20, 0, 20);
    mark_all();
    for (int i = 0; i < 20; i++) begin
      both(LrPreHdr, rand_two(env.c.hdr_cw_w), LrWirePl, rand_two(env.c.pl_cw_w));
    end
    env.drain(5000, {name, " header before the link, payload on the link"});
    expect_phase("header before the link, payload on the link", 20, 0, 0, 0, 0, 0);
    // 8
    mark_all();
    for (int i = 0; i < 20; i++) begin
      r = new(LrWireHdr, LrFlitNew, rand_two(env.c.hdr_cw_w));
      inject(r);
      env.wait_cycles(12);
      r = new(LrWirePl, LrFlitNew, rand_two(env.c.pl_cw_w));
      inject(r);
      env.wait_cycles(12);
    end
    env.drain(5000, {name, " link errors"});
    expect_phase("link errors on clean flits", 0, 0, 0, 20, 20, 40);
    // 9
    mark_all();
    env.src.auto_pct    = 100;
    env.inj.pre_pct     = 100;
    env.inj.pre_dbl_pct = 100;
    env.wait_cycles(2000);
    env.inj.pre_pct = 0;
    env.drain(5000, {name, " every flit damaged before the sender"});
    n  = env.sb.acc_hdr_pre - m_hdr_pre;
    n2 = env.sb.acc_pl_pre - m_pl_pre;
    if (n + n2 < 1000) fail($sformatf("every flit damaged: only %0d flits accepted", n + n2));
    expect_phase("every flit before the link", n, n2, 0, 0, 0, 0);
    // 10
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    env.inj.pre_dbl_pct = 70;
    for (int half = 0; half < 2; half++) begin
      env.inj.fwd_pct = 3;
      env.inj.bwd_pct = 3;
      for (int i = 0; i < cycles / 1000; i++) begin
        env.src.auto_pct   = $urandom_range(100, 5);
        env.src.idle_pct   = $urandom_range(30);
        env.src.poison_pct = 10;
        env.inj.pre_pct    = 5;
        env.snk.set_hold(0, $urandom_range(5));
        env.snk.disc_pct = 5;
        env.wait_cycles(500);
      end
      if (half == 0) begin
        $display("%s: reset under traffic at cycle %0d", name, env.cyc);
        env.reset_dut(3);
      end
    end
    env.inj.pre_pct = 0;
    $display("RESULT %s random: %0d retries, %0d replayed flits, %0d damaged before the sender",
             name, env.d_retry, env.d_replay, env.inj.pre_hits);
  endtask

endclass
