// ori_mi_quiesce_test: quiesce of the MI at unit level (AXI network interface specification,
// "Quiesce"). The bench stands for the clock crossing's fence: it stops presenting new
// requests and raises quiesce_req only once every request has been accepted. Checks, in four
// rounds with reads and writes in flight (emulator latency 20 to 200 cycles): quiesce_ack is
// low while any transaction is open and rises within AckMax cycles of the last completion,
// with idle_o high and stat_o mirroring request and acknowledge; with RREADY held low the
// acknowledge does not rise until RREADY does; the acknowledge stays high while the request is
// high, falls in the cycle after the request falls, and new traffic then completes. The MI
// never refuses a request (it has no fence of its own): a request sent while the request is
// high (which the crossing would hold back) is still answered normally. Fenced requests
// answered SLVERR are the SI's (ori_si tests).
class ori_mi_quiesce_test extends ori_mi_base_test;

  localparam int unsigned AckMax = 20;

  int unsigned early_acks;
  bit          watching;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  // Acknowledge while something is open (records or manager outstanding).
  task watch();
    logic prev_req;
    prev_req = 1'b0;
    forever begin
      @(posedge ctl.clk_i);
      if (watching && ctl.rst_n && ctl.quiesce_ack === 1'b1 && ctl.quiesce_req === 1'b1 &&
          (env.mgr.outstanding != 0 || env.sb.recs.size() != 0)) begin
        early_acks++;
      end
      // stat_o mirrors the request (as the port, or registered: one cycle later) and the
      // acknowledge; the fence bits are the SI's and stay 0.
      if (ctl.rst_n && ((ctl.stat.quiesce_req !== ctl.quiesce_req &&
                         ctl.stat.quiesce_req !== prev_req) ||
                        ctl.stat.quiesce_ack !== ctl.quiesce_ack || ctl.stat.fenced !== 1'b0 ||
                        ctl.stat.fenced_rsp !== 1'b0)) begin
        fail("stat_o does not mirror quiesce_req and quiesce_ack (fenced bits 0)");
      end
      prev_req = ctl.quiesce_req;
    end
  endtask

  task round(int r, bit hold_r);
    int unsigned n;
    int unsigned t_last;
    for (int i = 0; i < 30; i++) env.mgr.send(make($urandom_range(1), ($urandom_range(7) == 0)));
    cycles(100);
    if (hold_r) env.mgr.r_ready_pct = 0;
    // Fence: every request accepted.
    n = 0;
    while ((env.mgr.wr_pend.size() + env.mgr.rd_pend.size() != 0 || env.mgr.cur_aw != null ||
            env.mgr.cur_ar != null) && n < 20000) begin
      @(posedge ctl.clk_i);
      n++;
    end
    ctl.quiesce_req <= 1'b1;
    if (hold_r) begin
      cycles(3000);
      if (ctl.quiesce_ack) fail($sformatf("round %0d: acknowledge with RREADY held low", r));
      env.mgr.r_ready_pct = 100;
    end
    n      = 0;
    t_last = 0;
    while (ctl.quiesce_ack !== 1'b1 && n < 50000) begin
      @(posedge ctl.clk_i);
      n++;
      if (t_last == 0 && env.mgr.outstanding == 0 && env.sb.idle()) t_last = n;
    end
    if (ctl.quiesce_ack !== 1'b1) begin
      fail($sformatf("round %0d: no acknowledge", r));
      return;
    end
    if (t_last == 0 || n - t_last > AckMax) begin
      fail($sformatf(
           "round %0d: acknowledge %0d cycles after the last completion (at most %0d)",
           r,
           n - t_last,
           AckMax
           ));
    end
    if (ctl.idle !== 1'b1) fail($sformatf("round %0d: acknowledge while idle_o is low", r));
    $display("quiesce round %0d: acknowledged %0d cycles after the request", r, n);
    cycles(100);
    if (ctl.quiesce_ack !== 1'b1) fail($sformatf("round %0d: acknowledge fell", r));
    ctl.quiesce_req <= 1'b0;
    @(posedge ctl.clk_i);
    @(posedge ctl.clk_i);
    #1ps;
    if (ctl.quiesce_ack !== 1'b0) fail($sformatf("round %0d: acknowledge after the release", r));
  endtask

  virtual task run();
    ori_axi_item it;
    early_acks = 0;
    watching   = 1'b1;
    reset();
    fork
      watch();
    join_none
    env.set_pressure(90);
    env.emu.lat_min = 20;
    env.emu.lat_max = 200;
    for (int r = 0; r < 4; r++) round(r, r == 2);
    // A request with the quiesce request high is still served.
    watching = 1'b0;
    ctl.quiesce_req <= 1'b1;
    cycles(50);
    it = burst(1'b0, 1, region_addr(0, 64'h80), 3);
    env.mgr.send(it);
    wait_done(it, "request during quiesce");
    ctl.quiesce_req <= 1'b0;
    cycles(5);
    for (int i = 0; i < 100; i++) env.mgr.send(make($urandom_range(1), 0));
    drain("after quiesce");
    if (early_acks != 0)
      fail($sformatf("%0d cycles acknowledged with transactions open", early_acks));
    final_checks();
  endtask

endclass
