// tb (axi5_agent_selfcheck): the AXI agents' AXI5 side, back to back on one ori_axi_if with no
// design between them (64-bit data, 32-bit addresses, as the edge fabric): the manager agent
// drives AW, W and AR, the subordinate agent answers, and two monitors watch the interface as
// the top-level bench's would: one as at an SI (checks AWADDRCHK, ARADDRCHK, WDATACHK), one as
// at an MI (checks RDATACHK). Shows that the checks of the top-level tests are not vacuous and
// that the agents inject what a test asks. Checks: 200 random bursts without injection: no
// wrong check bit at either monitor, no poison recorded; then, one at a time, a write with
// WDATACHK lane l flipped on one beat (each of the 8 lanes), a write and a read with AxADDRCHK
// byte b flipped (each of the 4 bytes), a read with RDATACHK lane l flipped by the subordinate
// on one beat (each lane): the watching monitor counts exactly one wrong cycle for each (the
// subordinate is always ready, so a beat or address is valid for one cycle), and the other
// counts none; a write with WPOISON on two beats and a read with RPOISON on two beats: the
// subordinate and the manager record poison on exactly those beats.
module tb;
  import ori_axi_agent_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  ori_axi_if bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  ori_axi_manager     mgr;
  ori_axi_subordinate sub;
  ori_axi_monitor     mon_si;  // watches what a manager drives (the fabric at an SI)
  ori_axi_monitor     mon_mi;  // watches what a subordinate drives (the fabric at an MI)
  int unsigned        errors = 0;

  initial begin
    mgr                  = new("mgr", bus, 32, 64, 8, 1);
    sub                  = new("sub", bus, 32, 64, 8, 1);
    mon_si               = new("mon_si", bus);
    mon_mi               = new("mon_mi", bus);
    mgr.axi5             = 1'b1;
    sub.axi5             = 1'b1;
    mon_si.axi5          = 1'b1;
    mon_si.fabric_is_mgr = 1'b1;
    mon_mi.axi5          = 1'b1;
    mon_si.chk_expected  = 1'b1;
    mon_mi.chk_expected  = 1'b1;
    mgr.narrow_pct       = 30;
    mgr.partial_pct      = 30;
    mgr.drive_idle();
    sub.drive_idle();
  end

  always @(posedge clk) begin
    if (mgr != null) begin
      mgr.clock_edge();
      sub.clock_edge();
      mon_si.clock_edge();
      mon_mi.clock_edge();
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic wait_idle();
    int unsigned n;
    n = 0;
    while (!mgr.idle() && n < 100000) begin
      @(posedge clk);
      n++;
    end
    repeat (10) @(posedge clk);
    if (!mgr.idle()) fail("the manager did not finish");
  endtask

  function automatic ori_axi_item incr(bit is_write, bit [63:0] addr, int unsigned len);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = 1;
    it.addr     = addr;
    it.len      = 8'(len);
    it.size     = 3'd3;
    it.burst    = ori_pkg::AxiBurstIncr;
    if (is_write) mgr.fill_beats(it, 1'b0);
    return it;
  endfunction

  // One injected transaction: each monitor must count exactly exp_si and exp_mi wrong cycles.
  task automatic one(string what, ori_axi_item it, int unsigned exp_si, int unsigned exp_mi);
    int unsigned si0;
    int unsigned mi0;
    si0 = mon_si.chk_errors;
    mi0 = mon_mi.chk_errors;
    mgr.send(it);
    wait_idle();
    if (mon_si.chk_errors - si0 != exp_si || mon_mi.chk_errors - mi0 != exp_mi) begin
      fail($sformatf(
           "%s: wrong cycles %0d at the SI-side and %0d at the MI-side monitor, %s%0d %0d",
           what,
           mon_si.chk_errors - si0,
           mon_mi.chk_errors - mi0,
           "expected ",
           exp_si,
           exp_mi
           ));
    end
  endtask

  initial begin
    ori_axi_item it;
    ori_axi_item rd;
    int unsigned n_inj;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    for (int unsigned n = 0; n < 200; n++) mgr.send(mgr.rand_burst($urandom_range(1)));
    wait_idle();
    if (mon_si.chk_errors != 0 || mon_mi.chk_errors != 0)
      fail($sformatf(
           "random bursts: %0d and %0d wrong cycles without injection",
           mon_si.chk_errors,
           mon_mi.chk_errors
           ));
    foreach (sub.done_q[i]) begin
      foreach (sub.done_q[i].wpoison[k])
      if (sub.done_q[i].wpoison[k] != '0) fail("WPOISON recorded without injection");
    end
    foreach (mgr.done_q[i]) begin
      foreach (mgr.done_q[i].rpoison[k])
      if (mgr.done_q[i].rpoison[k] != '0) fail("RPOISON recorded without injection");
    end
    if (mon_si.chk_cycles == 0 || mon_mi.chk_cycles == 0) fail("no check bits were checked");
    n_inj = 0;
    for (int unsigned l = 0; l < 8; l++) begin
      it = incr(1'b1, 64'h1000 + 64'(l) * 64'h100, 3);
      for (int unsigned k = 0; k < 4; k++) it.wchk_flip.push_back((k == l % 4) ? 16'(1) << l : '0);
      one($sformatf("WDATACHK lane %0d", l), it, 1, 0);
      rd                       = incr(1'b0, 64'h2000 + 64'(l) * 64'h100, 3);
      sub.r_chk_beat[rd.addr]  = l % 4;
      sub.r_chk_lanes[rd.addr] = 16'(1) << l;
      one($sformatf("RDATACHK lane %0d", l), rd, 0, 1);
      n_inj += 2;
    end
    for (int unsigned b = 0; b < 4; b++) begin
      it              = incr(1'b1, 64'h3000 + 64'(b) * 64'h100, 1);
      it.addrchk_flip = 8'(1) << b;
      one($sformatf("AWADDRCHK byte %0d", b), it, 1, 0);
      it              = incr(1'b0, 64'h3000 + 64'(b) * 64'h100, 1);
      it.addrchk_flip = 8'(1) << b;
      one($sformatf("ARADDRCHK byte %0d", b), it, 1, 0);
      n_inj += 2;
    end
    it = incr(1'b1, 64'h4000, 7);
    for (int unsigned k = 0; k < 8; k++) it.wpoison.push_back((k == 2 || k == 5) ? 2'b01 : 2'b00);
    one("WPOISON", it, 0, 0);
    rd                        = incr(1'b0, 64'h4000, 7);
    sub.r_poison_map[rd.addr] = 16'h0011;
    one("RPOISON", rd, 0, 0);
    foreach (sub.done_q[i]) begin
      if (sub.done_q[i].is_write && sub.done_q[i].addr == 64'h4000) begin
        for (int unsigned k = 0; k < 8; k++)
        if (sub.done_q[i].wpoison_at(k) != (k == 2 || k == 5))
          fail($sformatf("WPOISON beat %0d recorded %0d", k, sub.done_q[i].wpoison_at(k)));
      end
    end
    for (int unsigned k = 0; k < 8; k++)
    if (rd.rpoison_at(k) != (k == 0 || k == 4))
      fail($sformatf("RPOISON beat %0d recorded %0d", k, rd.rpoison_at(k)));
    $display("RESULT axi5_agent_selfcheck_injections %0d, check-bit cycles %0d and %0d", n_inj,
             mon_si.chk_cycles, mon_mi.chk_cycles);
    ori_tb_util_pkg::ori_tb_finish(errors + mgr.errors);
  end

  initial ori_tb_util_pkg::ori_tb_watchdog(10ms);
endmodule
