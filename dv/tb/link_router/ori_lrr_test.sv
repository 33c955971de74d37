// ori_lrr_test: uncorrectable errors on the input links of a router with the link layer on
// (architecture, "Link layer with retry": "an uncorrectable error on a link ends in a replay,
// not in a poisoned or lost packet"; link document, "Receiver", "Where it sits").
//   1. Random packets of 1 to 6 flits on every present input and VC to destinations the
//      reference model routes, random holds at every output buffer.
//   2. Directed, on every present input port in turn, each on a flit sent for the first
//      time and spaced apart: 8 uncorrectable headers (two random bits), 8 uncorrectable
//      payloads, every single bit of the forward control codeword, 8 single-bit flips of the
//      router's backward word. Expected at that port: one LinkErrHdr, LinkErrPl or
//      LinkErrCtrl of the router's receiver per forward flip and one retry of the bench
//      sender per forward flip; no event of the router's error outputs.
//   3. Random flips on every link of the router, both directions (forward 1 to 3 control
//      bits or 2 header or payload bits, backward 1 to 3 bits), 8,000 cycles.
// With +clkgate or +late_clkgate the router's clock gate is enabled, and it must have closed
// in some cycles. Every phase drains: every flit delivered once, unchanged (so never
// poisoned), in order per input VC, packets contiguous per output VC (scoreboard), no router
// error event, and every bench sender's credit counters back at the router's depth.
class ori_lrr_test;
  ori_lrr_env env;
  string      name;
  int         errors;

  function new(ori_lrr_env environment, string test_name);
    this.env    = environment;
    this.name   = test_name;
    this.errors = 0;
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  task flip(int unsigned p, int kind, ori_tb_flit_pkg::cw_vec_t mask);
    int waited;
    env.request(p, kind, mask);
    if (env.trace)
      $display(
          "trace cycle %0d: flip kind %0d on input %0d, mask %h", env.vif.cycle, kind, p, mask
      );
    waited = 0;
    while (env.req_kind[p] >= 0 && waited < 2000) begin
      @(posedge env.vif.clk_i);
      waited++;
    end
    if (env.req_kind[p] >= 0) fail($sformatf("flip kind %0d on input %0d never applied", kind, p));
    env.req_kind[p] = -1;
    repeat (16) @(posedge env.vif.clk_i);
  endtask

  function ori_tb_flit_pkg::cw_vec_t two(int unsigned w);
    ori_tb_flit_pkg::cw_vec_t m;
    int unsigned              a;
    int unsigned              b;
    a    = $urandom_range(w - 1);
    b    = (a + 1 + $urandom_range(w - 2)) % w;
    m    = '0;
    m[a] = 1'b1;
    m[b] = 1'b1;
    return m;
  endfunction

  task directed(int unsigned p);
    longint unsigned hdr0;
    longint unsigned pl0;
    longint unsigned ctrl0;
    longint unsigned rt0;
    int unsigned     nctrl;
    hdr0  = env.rtr_rx_evt[p][ori_pkg::LinkErrHdr];
    pl0   = env.rtr_rx_evt[p][ori_pkg::LinkErrPl];
    ctrl0 = env.rtr_rx_evt[p][ori_pkg::LinkErrCtrl];
    rt0   = env.in_retries[p];
    nctrl = NumVc + 4 + ori_tb_flit_pkg::secded_r(NumVc + 4);
    for (int i = 0; i < 8; i++) flip(p, 1, two(env.c.hdr_cw_w));
    for (int i = 0; i < 8; i++) flip(p, 2, two(env.c.pl_cw_w));
    for (int unsigned b = 0; b < nctrl; b++) flip(p, 0, ori_tb_flit_pkg::cw_vec_t'(1) << b);
    for (int i = 0; i < 8; i++) flip(p, 3, ori_tb_flit_pkg::cw_vec_t'(1) << $urandom_range(19));
    if (env.rtr_rx_evt[p][ori_pkg::LinkErrHdr] - hdr0 != 8) begin
      fail($sformatf(
           "input %0d: %0d LinkErrHdr, expected 8", p, env.rtr_rx_evt[p][ori_pkg::LinkErrHdr] - hdr0
           ));
    end
    if (env.rtr_rx_evt[p][ori_pkg::LinkErrPl] - pl0 != 8) begin
      fail($sformatf(
           "input %0d: %0d LinkErrPl, expected 8", p, env.rtr_rx_evt[p][ori_pkg::LinkErrPl] - pl0));
    end
    if (env.rtr_rx_evt[p][ori_pkg::LinkErrCtrl] - ctrl0 != nctrl) begin
      fail($sformatf(
           "input %0d: %0d LinkErrCtrl, expected %0d",
           p,
           env.rtr_rx_evt[p][ori_pkg::LinkErrCtrl] - ctrl0,
           nctrl
           ));
    end
    if (env.in_retries[p] - rt0 != 16 + nctrl) begin
      fail($sformatf("input %0d: %0d retries, expected %0d", p, env.in_retries[p] - rt0, 16 + nctrl
           ));
    end
  endtask

  task run();
    longint unsigned out0;
    int              errs;
    env.start();
    env.reset_dut(4);
    for (int p = 0; p < ori_pkg::NumPorts; p++) env.snk[p].set_hold(0, 3);
    env.pkt_pct = 20;
    repeat (500) @(posedge env.vif.clk_i);
    env.drain(5000, {name, " random traffic"});
    out0        = env.sb.out_flits;
    env.pkt_pct = 20;
    for (int p = 0; p < ori_pkg::NumPorts; p++) if (env.port_en[p]) directed(p);
    env.drain(5000, {name, " directed flips on the input links"});
    env.pkt_pct = 25;
    env.fwd_pct = 2;
    env.bwd_pct = 2;
    repeat (8000) @(posedge env.vif.clk_i);
    env.drain(20000, {name, " random flips on every link"});
    $display("RESULT link_router_retry_%s %0d flits delivered, %0d flips, %0d input retries", name,
             env.sb.out_flits, env.flips, total_in_retries());
    $display("%s: %0d cycles with the clock gate closed", name, env.gated_cycles);
    if (($test$plusargs(
            "clkgate"
        ) || $test$plusargs(
            "late_clkgate"
        )) && env.gated_cycles == 0) begin
      fail("the clock gate never closed: the gated run tested nothing more");
    end
    errs = errors + env.errors + env.sb.errors;
    for (int p = 0; p < ori_pkg::NumPorts; p++) errs += env.snk[p].errors;
    ori_tb_util_pkg::ori_tb_finish(errs);
  endtask

  function longint unsigned total_in_retries();
    longint unsigned n;
    n = 0;
    for (int p = 0; p < ori_pkg::NumPorts; p++) n += env.in_retries[p];
    return n;
  endfunction

endclass
