// ori_tb_global_test: the global registers of one ori_cfg (register specification, "Global
// registers"), over an APB manager, against the bench's own table of the specification
// (offsets and fields in ori_tb_regs_pkg, configuration readback numbers in exp, typed in the
// bench from the architecture's configuration table). Steps:
//   the timeout tick from reset (first tick 64 cycles after reset, then every 64 cycles),
//   then for several TIMEOUT_PRESCALE values every TIMEOUT_PRESCALE + 1 cycles, and a value
//   written below the running count (a tick in the next cycle, then the new period)
//   reset values of every register, CTRL and timeout limit outputs after reset
//   RO registers ignore writes (no PSLVERR); WO registers read zero
//   CTRL, TIMEOUT_LIMIT, TIMEOUT_PRESCALE, SI_TIMEOUT_LIMIT, CNT_CTRL and QUIESCE_REQ
//   read/write, their outputs in the cycle after the access phase (CNT_CTRL.clear a one-cycle
//   pulse there, reading 0); byte strobes; paddr[1:0] ignored
//   QUIESCE_ACK read-only: it reads the quiesce acknowledges the test drives (bits from
//   CFG_EP.endpoints up read 0) and ignores writes
//   IRQ_STATUS, IRQ_ENABLE and IRQ_TEST against the summary inputs the test drives, and the
//   interrupt outputs for every combination with CTRL.err_report_en (which gates the error
//   interrupt but not IRQ_TEST.error); ERR_GROUP against the group inputs the test drives
//   (bits from the router count up read 0)
//   PSLVERR on the unmapped offsets of the block and on addresses beyond it, reads and
//   writes, with no register changed
//   a random phase of transfers over the whole map with random idle cycles, against a shadow
//   node register window transfers on a chain that returns the request word unanswered:
//   PSLVERR long before the chain's time-out, NODE_ERR.unanswered and NODE_ERR_ADDR; a write
//   with a byte strobe clear: PSLVERR and NODE_ERR.strobe; NODE_ERR write-1-to-clear bit by
//   bit, NODE_ERR_ADDR kept while NODE_ERR is nonzero; reset: every storage field and
//   NODE_ERR back to reset
// Throughout, a timebase model written from the register specification ("Timeout
// timebase": a count from 0 up to TIMEOUT_PRESCALE, restarting and ticking the cycle it is at
// or above the prescaler; a new prescaler from the cycle after the access phase of its write)
// predicts timeout_tick_o in every cycle, and timeout_limit_o, si_timeout_limit_o, cnt_ctrl_o
// and quiesce_req_o are compared with their registers in every cycle (cnt_ctrl_o.clear high
// exactly in the cycle after the access phase of a write of CNT_CTRL with bit 2 set); the
// model snoops the APB bus for the writes. Every completed read of QUIESCE_ACK is compared
// with the acknowledges driven one or two cycles before its access phase.
class ori_tb_global_test;

  string name;
  ori_apb_manager mgr;
  virtual ori_tb_regs_ctl_if ctl;
  ori_tb_cfg_expect_t exp;
  int unsigned addr_w;
  int unsigned num_random = 400;
  int unsigned errors;
  int unsigned checks;
  // Shadow of the storage fields
  bit [31:0] ctrl_q;
  bit [31:0] limit_q;
  bit [31:0] prescale_q;
  bit [31:0] irq_en_q;
  bit [31:0] irq_test_q;
  bit [31:0] si_limit_q;
  bit [31:0] cnt_ctrl_q;
  bit [31:0] qreq_q;
  bit [31:0] qack_q;  // quiesce acknowledges driven now
  int unsigned num_ep;
  int unsigned num_qack_reads;
  int unsigned num_qack_lat[3];  // reads matching the input 1, 2 back
  int unsigned num_clear_pulses;
  bit [1:0] sum_q;  // summary inputs driven now {timeout, error}
  bit [31:0] group_q;  // group inputs driven now
  // NODE_ERR flags and NODE_ERR_ADDR as the window transfers made them (register
  // specification, "Node register window"); every window transfer of this bench fails (the
  // chain returns the request word unanswered, or a write has a byte strobe clear)
  bit [31:0] node_err_q;
  bit [31:0] node_err_addr_q;
  int unsigned num_window;
  // Timebase model and tick log (ctl.cycle of every cycle with timeout_tick_o high)
  bit report_figures;
  int unsigned release_cycle;
  int unsigned tick_log[$];
  int unsigned num_tick_checks;

  function new(string name_val, ori_apb_manager mgr_val, virtual ori_tb_regs_ctl_if ctl_val,
               ori_tb_cfg_expect_t exp_val, int unsigned addr_w_val);
    this.name        = name_val;
    this.mgr         = mgr_val;
    this.ctl         = ctl_val;
    this.exp         = exp_val;
    this.addr_w      = addr_w_val;
    errors           = 0;
    checks           = 0;
    report_figures   = 1'b0;
    release_cycle    = 0;
    num_tick_checks  = 0;
    num_ep           = exp_val.ep;
    num_qack_reads   = 0;
    num_qack_lat     = '{0, 0, 0};
    num_clear_pulses = 0;
  endfunction

  function bit [31:0] ep_mask();
    return 32'((64'd1 << num_ep) - 64'd1);
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  function void check_eq(string what, bit [31:0] got, bit [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, got, want));
  endfunction

  function void check_bit(string what, bit got, bit want);
    checks++;
    if (got !== want) fail($sformatf("%s: %0b, expected %0b", what, got, want));
  endfunction

  // Configuration readback values of the specification's field layout.
  function bit [31:0] cfg_topo();
    return {8'(exp.mesh_y), 8'(exp.mesh_x), 8'(exp.routers), 4'h0, 2'(exp.routing), 2'(exp.topo)};
  endfunction

  function bit [31:0] cfg_width();
    return {8'(exp.ring_size), 8'(exp.vc_depth), 8'(exp.axi_data_w), 8'(exp.flit_w)};
  endfunction

  function bit [31:0] cfg_ep();
    return {7'h0, exp.link_retry, 8'(exp.si), 8'(exp.mi), 8'(exp.ep)};
  endfunction

  // Address as the design sees it (the bench's adapter keeps the low addr_w bits).
  function bit [31:0] eff_addr(bit [31:0] addr);
    return (addr_w >= 32) ? addr : (addr & ((32'h1 << addr_w) - 1));
  endfunction

  function bit is_outside(bit [31:0] addr);
    return (eff_addr(addr) >> BlockAddrW) != 0;
  endfunction

  function bit in_window(bit [31:0] addr);
    return !is_outside(addr) && eff_addr(addr) >= WindowBase;
  endfunction

  // Expected PSLVERR of a transfer to addr: every window transfer fails here.
  function bit exp_slverr(bit [31:0] addr);
    return is_outside(addr) || in_window(addr) || !is_mapped(reg_offset(eff_addr(addr)));
  endfunction

  function bit [31:0] router_mask();
    return 32'((64'd1 << exp.routers) - 64'd1);
  endfunction

  // A failed window transfer: its NODE_ERR flag, and NODE_ERR_ADDR when NODE_ERR was zero.
  function void window_fail(bit [31:0] addr, bit write, bit [3:0] strb);
    bit [31:0] a;
    bit [31:0] flag;
    a    = eff_addr(addr);
    flag = (write && strb != 4'hF) ? NodeErrStrobe : NodeErrUnanswered;
    if (node_err_q == 0) node_err_addr_q = node_err_addr_value(a[16:12], a[11:0] & 12'hFFC, write);
    node_err_q |= flag;
    num_window++;
  endfunction

  // Expected read value of a mapped offset; check_value is low where the specification gives
  // no value to compare with (CHAIN_ADDR and CHAIN_WDATA before the first write).
  function bit [31:0] exp_read(bit [31:0] offset, output bit check_value);
    check_value = 1'b1;
    unique case (offset)
      RegId:              return IdValue;
      RegVersion:         return VersionValue;
      RegCfgTopo:         return cfg_topo();
      RegCfgWidth:        return cfg_width();
      RegCfgEp:           return cfg_ep();
      RegCtrl:            return ctrl_q;
      RegTimeoutLimit:    return limit_q;
      RegTimeoutPrescale: return prescale_q;
      RegIrqStatus:       return 32'(sum_q);
      RegIrqEnable:       return irq_en_q;
      RegIrqTest:         return irq_test_q;
      RegSiTimeoutLimit:  return si_limit_q;
      RegCntCtrl:         return cnt_ctrl_q;
      RegQuiesceReq:      return qreq_q;
      RegQuiesceAck:      return qack_q & ep_mask();
      RegNodeErr:         return node_err_q;
      RegNodeErrAddr:     return node_err_addr_q;
      RegErrGroup:        return group_q & router_mask();
      default:            return 32'h0;
    endcase
  endfunction

  function void shadow_write(bit [31:0] offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] m;
    m = strb_mask(strb);
    unique case (offset)
      RegCtrl:            ctrl_q = ((ctrl_q & ~m) | (data & m)) & CtrlMask;
      RegTimeoutLimit:    limit_q = ((limit_q & ~m) | (data & m)) & TimeoutMask;
      RegTimeoutPrescale: prescale_q = ((prescale_q & ~m) | (data & m)) & TimeoutMask;
      RegIrqEnable:       irq_en_q = ((irq_en_q & ~m) | (data & m)) & IrqMask;
      RegIrqTest:         irq_test_q = ((irq_test_q & ~m) | (data & m)) & IrqMask;
      RegSiTimeoutLimit:  si_limit_q = ((si_limit_q & ~m) | (data & m)) & TimeoutMask;
      RegCntCtrl:         cnt_ctrl_q = ((cnt_ctrl_q & ~m) | (data & m)) & CntCtrlMask;
      RegQuiesceReq:      qreq_q = (qreq_q & ~m) | (data & m);
      RegNodeErr:         node_err_q = node_err_q & ~(data & m & NodeErrMask);
      default:            ;
    endcase
  endfunction

  task check_ctrl_ports(string when);
    check_bit({when, ": clkgate_en_o"}, ctl.clkgate_en, ctrl_q[CtrlClkgateEn]);
    check_bit({when, ": err_report_en_o"}, ctl.err_report_en, ctrl_q[CtrlErrReportEn]);
    check_eq({when, ": timeout_limit_o"}, 32'(ctl.timeout_limit), limit_q);
    check_eq({when, ": si_timeout_limit_o"}, 32'(ctl.si_timeout_limit), si_limit_q);
    check_bit({when, ": cnt_ctrl_o.enable"}, ctl.cnt_ctrl.enable, cnt_ctrl_q[CntEnable]);
    check_bit({when, ": cnt_ctrl_o.freeze"}, ctl.cnt_ctrl.freeze, cnt_ctrl_q[CntFreeze]);
    check_eq({when, ": quiesce_req_o"}, 32'(ctl.quiesce_req), qreq_q);
    check_irq(when);
  endtask

  // Interrupts (reliability specification, "Summary chain and interrupts"; register
  // specification, "Interrupts"): each output is its summary bit ANDed with its enable (the
  // error one also with CTRL.err_report_en), ORed with its test bit. Called when the summary
  // inputs, CTRL and the IRQ registers have been stable for at least three cycles.
  task check_irq(string when);
    bit [1:0] want;
    want = (sum_q & irq_en_q[1:0] & {1'b1, ctrl_q[CtrlErrReportEn]}) | irq_test_q[1:0];
    check_bit({when, ": irq_error_o"}, ctl.irq_error, want[0]);
    check_bit({when, ": irq_timeout_o"}, ctl.irq_timeout, want[1]);
  endtask

  // Drives the quiesce acknowledges from the next edge on.
  task set_qack(bit [31:0] v);
    @(posedge ctl.clk_i);
    ctl.quiesce_ack <= v;
    qack_q = v;
  endtask

  // Drives the group inputs of the summary chain from the next edge on.
  task set_group(bit [31:0] v);
    @(posedge ctl.clk_i);
    ctl.sum_group <= v;
    group_q = v;
  endtask

  // Drives the summary inputs {timeout, error} from the next edge on.
  task set_sum(bit [1:0] v);
    @(posedge ctl.clk_i);
    ctl.sum_error   <= v[0];
    ctl.sum_timeout <= v[1];
    sum_q = v;
  endtask

  task do_read(bit [31:0] addr, output bit [31:0] data, output bit slverr);
    mgr.read(addr, data, slverr);
    check_bit($sformatf("PSLVERR of a read of 0x%08h", addr), slverr, exp_slverr(addr));
    if (in_window(addr)) begin
      window_fail(addr, 1'b0, 4'h0);
      check_eq($sformatf("failed window read of 0x%08h: PRDATA", addr), data, 32'h0);
    end
  endtask

  task do_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit slverr;
    mgr.write_strb(addr, data, strb, slverr);
    check_bit($sformatf("PSLVERR of a write of 0x%08h", addr), slverr, exp_slverr(addr));
    if (in_window(addr)) window_fail(addr, 1'b1, strb);
    else if (!exp_slverr(addr)) shadow_write(reg_offset(eff_addr(addr)), data, strb);
  endtask

  // Reads every mapped register and compares with the expected values.
  task check_all(string when);
    bit [31:0] data;
    bit        slverr;
    bit        check_value;
    bit [31:0] want;
    for (int unsigned i = 0; i < NumMapped; i++) begin
      do_read(MappedRegs[i], data, slverr);
      want = exp_read(MappedRegs[i], check_value);
      if (check_value) check_eq($sformatf("%s: %s", when, reg_name(MappedRegs[i])), data, want);
    end
  endtask

  task reset_dut();
    ctl.rst_n <= 1'b0;
    repeat (4) @(posedge ctl.clk_i);
    ctl.rst_n <= 1'b1;
    // The cycle after this edge is the first one out of reset.
    release_cycle = ctl.cycle + 1;
    tick_log.delete();
    mgr.wait_reset();
    ctrl_q          = CtrlReset;
    limit_q         = TimeoutLimitReset;
    prescale_q      = TimeoutPrescaleReset;
    irq_en_q        = 32'h0;
    irq_test_q      = 32'h0;
    si_limit_q      = SiTimeoutLimitReset;
    cnt_ctrl_q      = CntCtrlReset;
    qreq_q          = 32'h0;
    node_err_q      = 32'h0;
    node_err_addr_q = 32'h0;
  endtask

  // Timebase model: state of the cycle that an edge ends (tick_exp, cnt, pre), compared with
  // the design's outputs sampled at that edge, then advanced. A completed APB write to
  // TIMEOUT_LIMIT or TIMEOUT_PRESCALE changes the value from the next cycle on.
  task tick_model();
    bit [31:0] cnt;
    bit [31:0] pre;
    bit [31:0] lim;
    bit        tick_exp;
    bit [31:0] addr;
    bit [31:0] m;
    bit [31:0] si_lim;
    bit [31:0] cc;
    bit        clr_exp;
    bit [31:0] qr;
    bit [31:0] qa_hist  [3];  // quiesce acknowledges of this cycle, 1 and 2 cycles back
    cnt      = 0;
    pre      = TimeoutPrescaleReset;
    lim      = TimeoutLimitReset;
    tick_exp = 1'b0;
    si_lim   = SiTimeoutLimitReset;
    cc       = CntCtrlReset;
    clr_exp  = 1'b0;
    qr       = 32'h0;
    qa_hist  = '{0, 0, 0};
    forever begin
      @(posedge ctl.clk_i);
      qa_hist[2] = qa_hist[1];
      qa_hist[1] = qa_hist[0];
      qa_hist[0] = ctl.quiesce_ack;
      if (ctl.rst_n !== 1'b1) begin
        cnt      = 0;
        pre      = TimeoutPrescaleReset;
        lim      = TimeoutLimitReset;
        tick_exp = 1'b0;
        si_lim   = SiTimeoutLimitReset;
        cc       = CntCtrlReset;
        clr_exp  = 1'b0;
        qr       = 32'h0;
        continue;
      end
      if (32'(ctl.si_timeout_limit) !== si_lim || $isunknown(ctl.si_timeout_limit)) begin
        fail($sformatf(
             "si_timeout_limit_o 0x%04h in cycle %0d, SI_TIMEOUT_LIMIT 0x%04h",
             ctl.si_timeout_limit,
             ctl.cycle,
             si_lim
             ));
      end
      if ($isunknown(
              ctl.cnt_ctrl
          ) || ctl.cnt_ctrl.enable !== cc[CntEnable] || ctl.cnt_ctrl.freeze !== cc[CntFreeze] ||
              ctl.cnt_ctrl.clear !== clr_exp) begin
        fail($sformatf(
             "cnt_ctrl_o {enable, freeze, clear} %03b in cycle %0d, expected %03b",
             ctl.cnt_ctrl,
             ctl.cycle,
             {
               cc[CntEnable], cc[CntFreeze], clr_exp
             }
             ));
      end
      if (ctl.cnt_ctrl.clear === 1'b1) num_clear_pulses++;
      if (32'(ctl.quiesce_req) !== qr || $isunknown(ctl.quiesce_req)) begin
        fail($sformatf(
             "quiesce_req_o 0x%08h in cycle %0d, QUIESCE_REQ 0x%08h", ctl.quiesce_req, ctl.cycle, qr
             ));
      end
      num_tick_checks++;
      if (ctl.timeout_tick !== tick_exp) begin
        fail($sformatf(
             "timeout_tick_o %0b in cycle %0d, timebase model %0b (prescaler %0d)",
             ctl.timeout_tick,
             ctl.cycle,
             tick_exp,
             pre
             ));
      end
      if (32'(ctl.timeout_limit) !== lim || $isunknown(ctl.timeout_limit)) begin
        fail($sformatf(
             "timeout_limit_o 0x%04h in cycle %0d, TIMEOUT_LIMIT 0x%04h",
             ctl.timeout_limit,
             ctl.cycle,
             lim
             ));
      end
      if (ctl.timeout_tick === 1'b1) tick_log.push_back(ctl.cycle);
      // Next cycle
      if (cnt >= pre) begin
        cnt      = 0;
        tick_exp = 1'b1;
      end else begin
        cnt      = cnt + 1;
        tick_exp = 1'b0;
      end
      addr = eff_addr(mgr.vif.paddr);
      if (mgr.vif.psel === 1'b1 && mgr.vif.penable === 1'b1 && mgr.vif.pready === 1'b1 &&
          mgr.vif.pwrite === 1'b1 && !is_outside(
              addr
          )) begin
        m = strb_mask(mgr.vif.pstrb);
        if (reg_offset(addr) == RegTimeoutPrescale) begin
          pre = ((pre & ~m) | (mgr.vif.pwdata & m)) & TimeoutMask;
        end
        if (reg_offset(addr) == RegTimeoutLimit) begin
          lim = ((lim & ~m) | (mgr.vif.pwdata & m)) & TimeoutMask;
        end
        if (reg_offset(addr) == RegSiTimeoutLimit) begin
          si_lim = ((si_lim & ~m) | (mgr.vif.pwdata & m)) & TimeoutMask;
        end
        if (reg_offset(addr) == RegQuiesceReq) begin
          qr = (qr & ~m) | (mgr.vif.pwdata & m);
        end
        if (reg_offset(addr) == RegCntCtrl) begin
          cc = ((cc & ~m) | (mgr.vif.pwdata & m)) & CntCtrlMask;
        end
      end
      // CNT_CTRL.clear: a one-cycle pulse in the cycle after the access phase of its write
      clr_exp = (mgr.vif.psel === 1'b1 && mgr.vif.penable === 1'b1 && mgr.vif.pready === 1'b1 &&
                 mgr.vif.pwrite === 1'b1 && !is_outside(addr) && reg_offset(addr) == RegCntCtrl &&
          mgr.vif.pstrb[0] === 1'b1 && mgr.vif.pwdata[CntClear] === 1'b1);
      // A completed read of QUIESCE_ACK: the acknowledges of one or two cycles before
      if (mgr.vif.psel === 1'b1 && mgr.vif.penable === 1'b1 && mgr.vif.pready === 1'b1 &&
          mgr.vif.pwrite === 1'b0 && !is_outside(
              addr
          ) && reg_offset(
              addr
          ) == RegQuiesceAck) begin
        num_qack_reads++;
        if (mgr.vif.prdata === (qa_hist[1] & ep_mask())) num_qack_lat[1]++;
        if (mgr.vif.prdata === (qa_hist[2] & ep_mask())) num_qack_lat[2]++;
        if (mgr.vif.prdata !== (qa_hist[1] & ep_mask()) &&
            mgr.vif.prdata !== (qa_hist[2] & ep_mask())) begin
          fail($sformatf(
               "QUIESCE_ACK read 0x%08h in cycle %0d; acknowledges 0x%08h, 0x%08h before",
               mgr.vif.prdata,
               ctl.cycle,
               qa_hist[1],
               qa_hist[2]
               ));
        end
      end
    end
  endtask

  // Waits until tick_log holds count entries, at most max_cycles cycles.
  task wait_ticks(int unsigned count, int unsigned max_cycles);
    int unsigned waited;
    waited = 0;
    while (tick_log.size() < count && waited < max_cycles) begin
      @(posedge ctl.clk_i);
      waited++;
    end
    if (tick_log.size() < count) begin
      fail($sformatf(
           "%0d timeout ticks within %0d cycles, expected %0d", tick_log.size(), max_cycles, count
           ));
    end
  endtask

  // Intervals between the last num ticks of tick_log against period.
  function void check_period(string what, int unsigned num, int unsigned period);
    int unsigned sz;
    sz = tick_log.size();
    if (sz < num + 1) return;  // wait_ticks has reported the missing ticks
    for (int unsigned i = sz - num; i < sz; i++) begin
      checks++;
      if (tick_log[i] - tick_log[i-1] != period) begin
        fail($sformatf(
             "%s: ticks in cycles %0d and %0d, period %0d expected",
             what,
             tick_log[i-1],
             tick_log[i],
             period
             ));
      end
    end
  endfunction

  task step_tick();
    int unsigned plist[6] = '{0, 1, 2, 5, 17, 100};
    int unsigned a;
    int unsigned base;
    // From reset: the first tick 64 cycles after reset, then every 64 cycles.
    wait_ticks(4, 400);
    if (tick_log.size() >= 4) begin
      checks++;
      if (tick_log[0] - release_cycle != 64) begin
        fail($sformatf(
             "first timeout tick %0d cycles after reset, expected 64", tick_log[0] - release_cycle
             ));
      end
      check_period("reset prescaler", 3, 64);
      if (report_figures) begin
        $display("RESULT timeout_tick_period_reset %0d cycles target == 64",
                 tick_log[3] - tick_log[2]);
      end
    end
    foreach (plist[i]) begin
      do_write(RegTimeoutPrescale, plist[i], 4'hF);
      base = tick_log.size();
      wait_ticks(base + 5, 8 * (plist[i] + 1) + 16);
      check_period($sformatf("TIMEOUT_PRESCALE %0d", plist[i]), 3, plist[i] + 1);
    end
    // A prescaler written below the running count: a tick in the next cycle, then the new
    // period.
    do_write(RegTimeoutPrescale, 200, 4'hF);
    wait_ticks(tick_log.size() + 1, 400);
    mgr.idle(150);
    base = tick_log.size();
    do_write(RegTimeoutPrescale, 10, 4'hF);
    a = mgr.last_cycle;
    wait_ticks(base + 3, 100);
    if (tick_log.size() >= base + 3) begin
      checks++;
      if (tick_log[base] != a + 2) begin
        fail(
            $sformatf(
            "prescaler 10 written below the count in cycle %0d: next tick in %0d", a, tick_log[base]
            ));
      end
      check_period("TIMEOUT_PRESCALE 10 after a write below the count", 2, 11);
    end
    do_write(RegTimeoutPrescale, TimeoutPrescaleReset, 4'hF);
  endtask

  task step_reset_values();
    bit [31:0] data;
    bit        slverr;
    ctrl_q = CtrlReset;
    check_all("reset value");
    check_ctrl_ports("after reset");
  endtask

  task step_ro_wo();
    bit [31:0] data;
    bit slverr;
    bit [31:0] ro_regs[9] = '{
        RegQuiesceAck,
        RegId,
        RegVersion,
        RegCfgTopo,
        RegCfgWidth,
        RegCfgEp,
        RegNodeErrAddr,
        RegErrGroup,
        RegIrqStatus
    };
    foreach (ro_regs[i]) begin
      do_write(ro_regs[i], $urandom(), 4'hF);
      do_write(ro_regs[i], 32'hFFFF_FFFF, 4'hF);
      do_write(ro_regs[i], 32'h0, 4'hF);
    end
    // NODE_ERR with nothing set: a write of ones changes nothing
    do_write(RegNodeErr, 32'hFFFF_FFFF, 4'hF);
    check_all("after writes to RO registers");
  endtask

  task step_rw();
    bit [31:0] data;
    bit        slverr;
    bit [31:0] val;
    // CTRL: every field value, with the reserved bits written ones; the ports change in the
    // cycle after the access phase.
    for (int unsigned v = 0; v < 8; v++) begin
      bit [31:0] ctrl_prev;
      ctrl_prev = ctrl_q;
      val       = {30'h3FFF_FFFF & 30'($urandom()), 2'(v)};
      do_write(RegCtrl, val, 4'hF);
      check_bit("clkgate_en_o in the access phase of its write", ctl.clkgate_en,
                ctrl_prev[CtrlClkgateEn]);
      @(posedge ctl.clk_i);
      check_ctrl_ports($sformatf("cycle after CTRL write 0x%08h", val));
      do_read(RegCtrl, data, slverr);
      check_eq("CTRL read back", data, ctrl_q);
    end
    // TIMEOUT_LIMIT and TIMEOUT_PRESCALE: all ones, zero, walking ones, random; the limit
    // output in the cycle after the access phase (the timebase model checks every cycle).
    for (int unsigned k = 0; k < 36; k++) begin
      unique case (k)
        0:       val = 32'hFFFF_FFFF;
        1:       val = 32'h0;
        default: val = (k < 34) ? (32'h1 << (k - 2)) : $urandom();
      endcase
      do_write(RegTimeoutLimit, val, 4'hF);
      @(posedge ctl.clk_i);
      check_ctrl_ports($sformatf("cycle after TIMEOUT_LIMIT write 0x%08h", val));
      do_read(RegTimeoutLimit, data, slverr);
      check_eq($sformatf("TIMEOUT_LIMIT after 0x%08h", val), data, limit_q);
      // Small prescalers keep the timebase model busy with ticks.
      do_write(RegTimeoutPrescale, (k < 2) ? val : (val & 32'hFFFF_0007) | 32'(k[0]), 4'hF);
      do_read(RegTimeoutPrescale, data, slverr);
      check_eq($sformatf("TIMEOUT_PRESCALE after 0x%08h", val), data, prescale_q);
    end
    // Byte strobes
    for (int unsigned s = 0; s < 16; s++) begin
      do_write(RegTimeoutLimit, $urandom(), 4'(s));
      do_read(RegTimeoutLimit, data, slverr);
      check_eq($sformatf("TIMEOUT_LIMIT after a write with pstrb %04b", 4'(s)), data, limit_q);
      do_write(RegTimeoutPrescale, $urandom() & 32'hFFFF_00FF, 4'(s));
      do_read(RegTimeoutPrescale, data, slverr);
      check_eq($sformatf("TIMEOUT_PRESCALE after a write with pstrb %04b", 4'(s)), data,
               prescale_q);
    end
    // SI_TIMEOUT_LIMIT and QUIESCE_REQ: all ones, zero, walking ones, random; their outputs
    // in the cycle after the access phase (the cycle monitor checks every cycle)
    for (int unsigned k = 0; k < 36; k++) begin
      unique case (k)
        0:       val = 32'hFFFF_FFFF;
        1:       val = 32'h0;
        default: val = (k < 34) ? (32'h1 << (k - 2)) : $urandom();
      endcase
      do_write(RegSiTimeoutLimit, val, 4'hF);
      do_write(RegQuiesceReq, ~val, 4'hF);
      @(posedge ctl.clk_i);
      check_ctrl_ports($sformatf(
                       "cycle after SI_TIMEOUT_LIMIT 0x%08h, QUIESCE_REQ 0x%08h", val, ~val));
      do_read(RegSiTimeoutLimit, data, slverr);
      check_eq($sformatf("SI_TIMEOUT_LIMIT after 0x%08h", val), data, si_limit_q);
      do_read(RegQuiesceReq, data, slverr);
      check_eq($sformatf("QUIESCE_REQ after 0x%08h", ~val), data, qreq_q);
    end
    // CNT_CTRL: every value of {clear, freeze, enable} with the reserved bits written random;
    // clear reads 0 and pulses cnt_ctrl_o.clear for the one cycle after the access phase.
    for (int unsigned v = 0; v < 16; v++) begin
      int unsigned pulses;
      val    = {29'($urandom()), 3'(v)};
      pulses = num_clear_pulses;
      do_write(RegCntCtrl, val, 4'hF);
      check_bit("cnt_ctrl_o.clear in the access phase of its write", ctl.cnt_ctrl.clear, 1'b0);
      @(posedge ctl.clk_i);
      check_ctrl_ports($sformatf("cycle after CNT_CTRL write 0x%08h", val));
      check_bit($sformatf("cnt_ctrl_o.clear in the cycle after a write of 0x%08h", val),
                ctl.cnt_ctrl.clear, val[CntClear]);
      @(posedge ctl.clk_i);
      check_bit($sformatf("cnt_ctrl_o.clear two cycles after a write of 0x%08h", val),
                ctl.cnt_ctrl.clear, 1'b0);
      checks++;
      if (num_clear_pulses - pulses != 32'(val[CntClear])) begin
        fail($sformatf(
             "%0d clear pulses after a CNT_CTRL write of 0x%08h", num_clear_pulses - pulses, val));
      end
      do_read(RegCntCtrl, data, slverr);
      check_eq($sformatf("CNT_CTRL after 0x%08h", val), data, cnt_ctrl_q);
    end
    // Byte strobes on the new registers
    for (int unsigned s = 0; s < 16; s++) begin
      do_write(RegSiTimeoutLimit, $urandom(), 4'(s));
      do_read(RegSiTimeoutLimit, data, slverr);
      check_eq($sformatf("SI_TIMEOUT_LIMIT after a write with pstrb %04b", 4'(s)), data,
               si_limit_q);
      do_write(RegQuiesceReq, $urandom(), 4'(s));
      do_read(RegQuiesceReq, data, slverr);
      check_eq($sformatf("QUIESCE_REQ after a write with pstrb %04b", 4'(s)), data, qreq_q);
      do_write(RegCntCtrl, $urandom(), 4'(s));
      do_read(RegCntCtrl, data, slverr);
      check_eq($sformatf("CNT_CTRL after a write with pstrb %04b", 4'(s)), data, cnt_ctrl_q);
    end
    do_write(RegCntCtrl, CntCtrlReset, 4'hF);
    do_write(RegQuiesceReq, 32'h0, 4'hF);
    do_write(RegSiTimeoutLimit, SiTimeoutLimitReset, 4'hF);
    do_write(RegTimeoutPrescale, TimeoutPrescaleReset, 4'hF);
    do_write(RegCtrl, 32'h0, 4'h0);
    do_read(RegCtrl, data, slverr);
    check_eq("CTRL after a write with pstrb 0000", data, ctrl_q);
    // paddr[1:0] ignored
    for (int unsigned b = 1; b < 4; b++) begin
      do_write(RegQuiesceReq | b, $urandom(), 4'hF);
      do_read(RegQuiesceReq | ((b + 1) % 4), data, slverr);
      check_eq($sformatf("QUIESCE_REQ written at +%0d", b), data, qreq_q);
    end
    do_write(RegQuiesceReq, 32'h0, 4'hF);
  endtask

  // QUIESCE_ACK (register specification, "Quiesce"): reads the acknowledges driven at
  // quiesce_ack_i, bits from CFG_EP.endpoints up 0; read-only (writes ignored, no PSLVERR).
  // Every read is also compared by the cycle monitor with the inputs one or two cycles before.
  task step_qack();
    bit [31:0] data;
    bit        slverr;
    bit [31:0] v;
    for (int unsigned k = 0; k < 40; k++) begin
      unique case (k)
        0:       v = 32'hFFFF_FFFF;
        1:       v = 32'h0;
        default: v = (k < 34) ? (32'h1 << (k - 2)) : $urandom();
      endcase
      set_qack(v);
      mgr.idle(3);
      do_read(RegQuiesceAck, data, slverr);
      check_eq($sformatf("QUIESCE_ACK with acknowledges 0x%08h", v), data, v & ep_mask());
      do_write(RegQuiesceAck, ~data, 4'hF);
      do_read(RegQuiesceAck, data, slverr);
      check_eq($sformatf("QUIESCE_ACK after a write, acknowledges 0x%08h", v), data, v & ep_mask());
      do_read(RegQuiesceReq, data, slverr);
      check_eq("QUIESCE_REQ while the acknowledges change", data, qreq_q);
    end
    // Acknowledges changing every cycle while QUIESCE_ACK is read back to back
    fork
      begin
        repeat (60) set_qack($urandom());
      end
      begin
        repeat (20) do_read(RegQuiesceAck, data, slverr);
      end
    join
    set_qack(32'h0);
    mgr.idle(3);
    check_all("after the quiesce acknowledge step");
  endtask

  // Every combination of the summary inputs, IRQ_ENABLE and IRQ_TEST (reserved bits written
  // random): IRQ_STATUS reads the inputs, the interrupt outputs follow. Then the latency of an
  // output behind a summary change is measured and printed (the specification gives none).
  task step_irq();
    bit          [31:0] data;
    bit                 slverr;
    int unsigned        lat;
    // v[6] is CTRL.err_report_en (clkgate_en written random).
    for (int unsigned v = 0; v < 128; v++) begin
      set_sum(2'(v >> 4));
      do_write(RegCtrl, {30'($urandom()), 1'(v >> 6), 1'($urandom())}, 4'hF);
      do_write(RegIrqEnable, {30'($urandom()), 2'(v >> 2)}, 4'hF);
      do_write(RegIrqTest, {30'($urandom()), 2'(v)}, 4'hF);
      mgr.idle(4);
      check_irq($sformatf(
                "err_report_en %0b, summary %02b, IRQ_ENABLE %02b, IRQ_TEST %02b",
                1'(v >> 6),
                2'(v >> 4),
                2'(v >> 2),
                2'(v)
                ));
      do_read(RegIrqStatus, data, slverr);
      check_eq("IRQ_STATUS", data, 32'(sum_q));
      do_read(RegIrqEnable, data, slverr);
      check_eq("IRQ_ENABLE", data, irq_en_q);
      do_read(RegIrqTest, data, slverr);
      check_eq("IRQ_TEST", data, irq_test_q);
    end
    do_read(RegCtrl, data, slverr);
    check_eq("CTRL after the interrupt combinations", data, ctrl_q);
    // Directed: error summary and enable high, err_report_en clear: no error interrupt, the
    // timeout interrupt unaffected, IRQ_STATUS still reads the summary; IRQ_TEST.error still
    // forces the error interrupt; err_report_en set again: the interrupt returns.
    do_write(RegIrqTest, 32'h0, 4'hF);
    do_write(RegIrqEnable, IrqMask, 4'hF);
    do_write(RegCtrl, CtrlReset & ~(32'h1 << CtrlErrReportEn), 4'hF);
    set_sum(2'b11);
    mgr.idle(4);
    check_bit("err_report_en 0, error summary enabled: irq_error_o", ctl.irq_error, 1'b0);
    check_bit("err_report_en 0: irq_timeout_o", ctl.irq_timeout, 1'b1);
    do_read(RegIrqStatus, data, slverr);
    check_eq("err_report_en 0: IRQ_STATUS", data, 32'h3);
    do_write(RegIrqTest, 32'h1, 4'hF);
    mgr.idle(4);
    check_bit("err_report_en 0, IRQ_TEST.error: irq_error_o", ctl.irq_error, 1'b1);
    do_write(RegIrqTest, 32'h0, 4'hF);
    mgr.idle(4);
    check_bit("err_report_en 0, IRQ_TEST cleared: irq_error_o", ctl.irq_error, 1'b0);
    do_write(RegCtrl, CtrlReset, 4'hF);
    mgr.idle(4);
    check_bit("err_report_en set again: irq_error_o", ctl.irq_error, 1'b1);
    check_irq("after the err_report_en step");
    set_sum(2'b00);
    // Enabled, no test: each output follows its summary bit up and down.
    do_write(RegIrqTest, 32'h0, 4'hF);
    do_write(RegIrqEnable, IrqMask, 4'hF);
    for (int unsigned v = 0; v < 4; v++) begin
      set_sum(2'(v));
      lat = 0;
      @(posedge ctl.clk_i);
      while ({ctl.irq_timeout, ctl.irq_error} !== sum_q && lat < 8) begin
        @(posedge ctl.clk_i);
        lat++;
      end
      checks++;
      if (lat >= 8) fail($sformatf("interrupts do not follow summary %02b", 2'(v)));
      if (v == 1) begin
        // lat 0: the output changes in the first cycle the new input is seen
        $display("%s: irq_error_o changes %0d cycle(s) after its summary input", name, lat);
      end
    end
    set_sum(2'b00);
    do_write(RegIrqEnable, 32'h0, 4'hF);
    mgr.idle(4);
    check_irq("after the interrupt step");
  endtask

  task step_errors();
    bit [31:0] data;
    bit        slverr;
    bit [31:0] addr;
    bit [31:0] outside[$];
    for (int unsigned i = 0; i < NumUnmapped; i++) begin
      do_read(UnmappedRegs[i], data, slverr);
      do_write(UnmappedRegs[i], $urandom(), 4'hF);
      do_write(UnmappedRegs[i] | 2, $urandom(), 4'hF);
    end
    // Beyond the block: each address bit above it, aliases of CTRL, QUIESCE_REQ and of the
    // window, random
    for (int unsigned b = BlockAddrW; b < addr_w; b++) begin
      outside.push_back((32'h1 << b) | RegCtrl);
      outside.push_back((32'h1 << b) | RegQuiesceReq);
      outside.push_back((32'h1 << b) | window_addr(1, 12'h400));
      outside.push_back((32'h1 << b) | RegTimeoutPrescale);
    end
    for (int unsigned k = 0; k < 16; k++) begin
      do addr = eff_addr($urandom()); while (!is_outside(addr));
      outside.push_back(addr);
    end
    foreach (outside[i]) begin
      do_write(outside[i], ~ctrl_q, 4'hF);
      do_read(outside[i], data, slverr);
    end
    check_all("after transfers to unmapped addresses");
    check_ctrl_ports("after transfers to unmapped addresses");
  endtask

  task step_random();
    bit [31:0] addr;
    bit [31:0] data;
    bit [31:0] want;
    bit        slverr;
    bit        check_value;
    bit [ 3:0] strb;
    set_sum(2'($urandom()));
    set_qack($urandom());
    mgr.idle_min = 0;
    mgr.idle_max = 3;
    for (int unsigned n = 0; n < num_random; n++) begin
      if ($urandom_range(9) == 0) begin
        addr = eff_addr($urandom());
      end else if ($urandom_range(9) == 0) begin
        addr = window_addr($urandom_range(31), 12'($urandom()));
      end else begin
        addr = 32'($urandom_range(31)) << 2 | 32'($urandom_range(3));
      end
      if ($urandom_range(1) == 1) begin
        data = $urandom();
        strb = ($urandom_range(3) == 0) ? 4'($urandom()) : 4'hF;
        do_write(addr, data, strb);
        if (!is_outside(
                addr
            ) && reg_offset(
                addr
            ) inside {RegCtrl, RegCntCtrl, RegQuiesceReq, RegSiTimeoutLimit}) begin
          @(posedge ctl.clk_i);
          check_ctrl_ports("random phase");
        end
      end else begin
        do_read(addr, data, slverr);
        if (!exp_slverr(addr)) begin
          want = exp_read(reg_offset(addr), check_value);
          if (check_value) check_eq($sformatf("random read of 0x%08h", addr), data, want);
        end
      end
    end
    mgr.idle_min = 0;
    mgr.idle_max = 0;
  endtask

  // Node register window (register specification, "Node register window"). The bench's chain
  // returns the request word unanswered after one register: every window transfer answers
  // PSLVERR, long before the chain's time-out of 64 + 4 * N cycles (at least 96 here), sets
  // NODE_ERR.unanswered and, while NODE_ERR read zero, NODE_ERR_ADDR; a failed read returns 0.
  // A write with a byte strobe clear answers PSLVERR without a chain access and sets
  // NODE_ERR.strobe. NODE_ERR clears bit by bit on a write of 1, NODE_ERR_ADDR keeps the first
  // failure while NODE_ERR is nonzero.
  task step_window();
    bit [31:0] data;
    bit        slverr;
    check_all("before the window transfers");
    do_read(window_addr(0, 12'h400), data, slverr);
    checks++;
    if (mgr.last_wait > 16) begin
      fail($sformatf("unanswered window read: %0d wait cycles, expected a few", mgr.last_wait));
    end
    $display("%s: unanswered window read, %0d PREADY-low cycles", name, mgr.last_wait);
    check_all("after an unanswered window read");
    do_write(window_addr(exp.routers - 1, 12'h804), $urandom(), 4'hF);
    check_all("after an unanswered window write (NODE_ERR_ADDR kept)");
    do_write(window_addr(2, 12'h208), $urandom(), 4'h7);
    check_all("after a window write with a byte strobe clear");
    // Clear one bit at a time: the address is kept while a bit is left.
    do_write(RegNodeErr, NodeErrStrobe, 4'hF);
    check_all("NODE_ERR.strobe cleared");
    do_write(RegNodeErr, 32'hFFFF_FFFF & ~NodeErrUnanswered, 4'hF);
    check_all("NODE_ERR written without its set bit");
    do_write(RegNodeErr, NodeErrUnanswered, 4'hF);
    check_all("NODE_ERR cleared");
    // Now the next failure loads the address again.
    do_write(window_addr(5, 12'hFFC), $urandom(), 4'h0);
    check_all("a strobe failure after the clear");
    do_read(window_addr(31, 12'h000) | 32'h3, data, slverr);
    check_all("an unanswered read of a misaligned window address");
    do_write(RegNodeErr, NodeErrMask, 4'hF);
    check_all("NODE_ERR cleared again");
  endtask

  // ERR_GROUP reads the group inputs of the summary chain; bits from the router count up read
  // 0. Read-only: writes change nothing.
  task step_group();
    bit [31:0] data;
    bit        slverr;
    for (int unsigned k = 0; k < 40; k++) begin
      unique case (k)
        0:       set_group(32'hFFFF_FFFF);
        1:       set_group(32'h0);
        default: set_group((k < 34) ? (32'h1 << (k - 2)) : $urandom());
      endcase
      mgr.idle(2);
      do_read(RegErrGroup, data, slverr);
      check_eq($sformatf("ERR_GROUP with inputs 0x%08h", group_q), data, group_q & router_mask());
      do_write(RegErrGroup, ~data, 4'hF);
      do_read(RegErrGroup, data, slverr);
      check_eq("ERR_GROUP after a write", data, group_q & router_mask());
    end
    set_group(32'h0);
  endtask

  task run();
    bit [31:0] data;
    bit        slverr;
    fork
      tick_model();
    join_none
    reset_dut();
    step_tick();
    step_reset_values();
    step_ro_wo();
    step_rw();
    step_qack();
    step_irq();
    step_group();
    step_errors();
    step_random();
    set_sum(2'b00);
    set_group($urandom());
    step_window();
    // Reset with every storage field away from its reset value
    do_write(RegCtrl, 32'h0, 4'hF);
    do_write(RegTimeoutLimit, 32'h0000_ABCD, 4'hF);
    do_write(RegTimeoutPrescale, 32'h0000_0003, 4'hF);
    do_write(RegIrqEnable, IrqMask, 4'hF);
    do_write(RegIrqTest, IrqMask, 4'hF);
    do_write(RegSiTimeoutLimit, 32'h0000_1234, 4'hF);
    do_write(RegCntCtrl, 32'h0000_0002, 4'hF);
    do_write(RegQuiesceReq, 32'hFFFF_FFFF, 4'hF);
    do_read(window_addr(3, 12'h400), data, slverr);
    do_write(window_addr(4, 12'h400), 32'h0, 4'h1);
    @(posedge ctl.clk_i);
    check_ctrl_ports("before reset");
    reset_dut();
    do_read(RegCtrl, data, slverr);
    check_eq("CTRL after a second reset", data, CtrlReset);
    do_read(RegTimeoutLimit, data, slverr);
    check_eq("TIMEOUT_LIMIT after a second reset", data, TimeoutLimitReset);
    do_read(RegTimeoutPrescale, data, slverr);
    check_eq("TIMEOUT_PRESCALE after a second reset", data, TimeoutPrescaleReset);
    do_read(RegIrqEnable, data, slverr);
    check_eq("IRQ_ENABLE after a second reset", data, 32'h0);
    do_read(RegIrqTest, data, slverr);
    check_eq("IRQ_TEST after a second reset", data, 32'h0);
    do_read(RegSiTimeoutLimit, data, slverr);
    check_eq("SI_TIMEOUT_LIMIT after a second reset", data, SiTimeoutLimitReset);
    do_read(RegCntCtrl, data, slverr);
    check_eq("CNT_CTRL after a second reset", data, CntCtrlReset);
    do_read(RegQuiesceReq, data, slverr);
    check_eq("QUIESCE_REQ after a second reset", data, 32'h0);
    // The timebase restarts: first tick 64 cycles after reset.
    wait_ticks(2, 200);
    if (tick_log.size() >= 2) begin
      checks++;
      if (tick_log[0] - release_cycle != 64 || tick_log[1] - tick_log[0] != 64) begin
        fail($sformatf(
             "ticks %0d and %0d cycles after the second reset, expected 64 and 128",
             tick_log[0] - release_cycle,
             tick_log[1] - release_cycle
             ));
      end
    end
    do_read(RegNodeErr, data, slverr);
    check_eq("NODE_ERR after a second reset", data, 32'h0);
    do_read(RegNodeErrAddr, data, slverr);
    check_eq("NODE_ERR_ADDR after a second reset", data, 32'h0);
    check_ctrl_ports("after a second reset");
    $display("%s: %0d checks, %0d mismatches, %0d APB transfers (%0d window), %s", name, checks,
             errors, mgr.num_reads + mgr.num_writes, num_window,
             $sformatf("%0d timebase cycles compared", num_tick_checks));
    $display("%s: %0d QUIESCE_ACK reads (%0d equal to the acknowledges 1 cycle before, %0d to %s",
             name, num_qack_reads, num_qack_lat[1], num_qack_lat[2],
             $sformatf("those 2 cycles before), %0d CNT_CTRL.clear pulses", num_clear_pulses));
  endtask

endclass
