// ori_tb_global_test: the global registers of one ori_cfg (register specification, "Global
// registers"), over an APB manager, against the bench's own table of the specification
// (offsets and fields in ori_tb_regs_pkg, configuration readback numbers in exp, typed in the
// bench from the architecture's configuration table). Steps:
//   reset values of every register, CTRL outputs after reset
//   RO registers ignore writes (no PSLVERR); WO registers read zero
//   CTRL read/write, its outputs in the cycle after the access phase; CHAIN_ADDR and
//   CHAIN_WDATA read back through their field masks; byte strobes; paddr[1:0] ignored
//   PSLVERR on the unmapped offsets of the block and on addresses beyond it, reads and
//   writes, with no register changed
//   a random phase of transfers over the whole map with random idle cycles, against a shadow
//   a CHAIN_CMD go on a chain that returns the request word unanswered: busy, then done and
//   err; reset: CTRL and CHAIN_STATUS back to their reset values
class ori_tb_global_test;

  string                            name;
  ori_apb_manager                   mgr;
  virtual ori_tb_regs_ctl_if        ctl;
  ori_tb_cfg_expect_t               exp;
  int unsigned                      addr_w;
  int unsigned                      num_random        = 400;
  int unsigned                      errors;
  int unsigned                      checks;
  // Shadow of the storage fields
  bit                        [31:0] ctrl_q;
  bit                        [31:0] chain_addr_q;
  bit                        [31:0] chain_wdata_q;
  bit                               chain_regs_known;
  bit                        [31:0] rdata_first;

  function new(string name_val, ori_apb_manager mgr_val, virtual ori_tb_regs_ctl_if ctl_val,
               ori_tb_cfg_expect_t exp_val, int unsigned addr_w_val);
    this.name   = name_val;
    this.mgr    = mgr_val;
    this.ctl    = ctl_val;
    this.exp    = exp_val;
    this.addr_w = addr_w_val;
    errors      = 0;
    checks      = 0;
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
    return {8'h0, 8'(exp.si), 8'(exp.mi), 8'(exp.ep)};
  endfunction

  // Address as the design sees it (the bench's adapter keeps the low addr_w bits).
  function bit [31:0] eff_addr(bit [31:0] addr);
    return (addr_w >= 32) ? addr : (addr & ((32'h1 << addr_w) - 1));
  endfunction

  function bit is_outside(bit [31:0] addr);
    return (eff_addr(addr) >> BlockAddrW) != 0;
  endfunction

  // Expected PSLVERR of a transfer to addr.
  function bit exp_slverr(bit [31:0] addr);
    return is_outside(addr) || !is_mapped(reg_offset(eff_addr(addr)));
  endfunction

  // Expected read value of a mapped offset; check_value is low where the specification gives
  // no value to compare with (CHAIN_ADDR and CHAIN_WDATA before the first write).
  function bit [31:0] exp_read(bit [31:0] offset, output bit check_value);
    check_value = 1'b1;
    unique case (offset)
      RegId:          return IdValue;
      RegVersion:     return VersionValue;
      RegCfgTopo:     return cfg_topo();
      RegCfgWidth:    return cfg_width();
      RegCfgEp:       return cfg_ep();
      RegCtrl:        return ctrl_q;
      RegChainAddr: begin
        check_value = chain_regs_known;
        return chain_addr_q;
      end
      RegChainWdata: begin
        check_value = chain_regs_known;
        return chain_wdata_q;
      end
      RegChainStatus: return 32'h0;
      RegChainRdata:  return rdata_first;
      default:        return 32'h0;  // CHAIN_CMD, CHAIN_CLEAR: write-only, read zero
    endcase
  endfunction

  function void shadow_write(bit [31:0] offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] m;
    m = strb_mask(strb);
    unique case (offset)
      RegCtrl:       ctrl_q = ((ctrl_q & ~m) | (data & m)) & CtrlMask;
      RegChainAddr:  chain_addr_q = ((chain_addr_q & ~m) | (data & m)) & ChainAddrMask;
      RegChainWdata: chain_wdata_q = (chain_wdata_q & ~m) | (data & m);
      default:       ;
    endcase
  endfunction

  task check_ctrl_ports(string when);
    check_bit({when, ": clkgate_en_o"}, ctl.clkgate_en, ctrl_q[CtrlClkgateEn]);
    check_bit({when, ": err_report_en_o"}, ctl.err_report_en, ctrl_q[CtrlErrReportEn]);
  endtask

  task do_read(bit [31:0] addr, output bit [31:0] data, output bit slverr);
    mgr.read(addr, data, slverr);
    check_bit($sformatf("PSLVERR of a read of 0x%08h", addr), slverr, exp_slverr(addr));
  endtask

  task do_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit slverr;
    mgr.write_strb(addr, data, strb, slverr);
    check_bit($sformatf("PSLVERR of a write of 0x%08h", addr), slverr, exp_slverr(addr));
    if (!exp_slverr(addr)) shadow_write(reg_offset(eff_addr(addr)), data, strb);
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
    mgr.wait_reset();
    ctrl_q           = CtrlReset;
    chain_regs_known = 1'b0;
  endtask

  task step_reset_values();
    bit [31:0] data;
    bit        slverr;
    ctrl_q           = CtrlReset;
    chain_regs_known = 1'b0;
    do_read(RegChainRdata, rdata_first, slverr);
    check_all("reset value");
    check_ctrl_ports("after reset");
    do_read(RegChainAddr, data, slverr);
    $display("%s: CHAIN_ADDR after reset 0x%08h, CHAIN_WDATA, CHAIN_RDATA not compared", name,
             data);
  endtask

  task step_ro_wo();
    bit [31:0] data;
    bit slverr;
    bit [31:0] ro_regs[7] = '{
        RegId,
        RegVersion,
        RegCfgTopo,
        RegCfgWidth,
        RegCfgEp,
        RegChainStatus,
        RegChainRdata
    };
    foreach (ro_regs[i]) begin
      do_write(ro_regs[i], $urandom(), 4'hF);
      do_write(ro_regs[i], 32'hFFFF_FFFF, 4'hF);
      do_write(ro_regs[i], 32'h0, 4'hF);
    end
    // CHAIN_CMD without go, CHAIN_CLEAR: no visible effect, read zero
    do_write(RegChainCmd, 32'hFFFF_FFFE, 4'hF);
    do_write(RegChainClear, 32'hFFFF_FFFF, 4'hF);
    check_all("after writes to RO and WO registers");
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
    // CHAIN_ADDR, CHAIN_WDATA: all ones, all zeros, walking ones, random
    for (int unsigned k = 0; k < 36; k++) begin
      unique case (k)
        0:       val = 32'hFFFF_FFFF;
        1:       val = 32'h0;
        default: val = (k < 34) ? (32'h1 << (k - 2)) : $urandom();
      endcase
      do_write(RegChainAddr, val, 4'hF);
      do_write(RegChainWdata, ~val, 4'hF);
      chain_regs_known = 1'b1;
      do_read(RegChainAddr, data, slverr);
      check_eq($sformatf("CHAIN_ADDR after 0x%08h", val), data, chain_addr_q);
      do_read(RegChainWdata, data, slverr);
      check_eq($sformatf("CHAIN_WDATA after 0x%08h", ~val), data, chain_wdata_q);
    end
    // Byte strobes
    for (int unsigned s = 0; s < 16; s++) begin
      do_write(RegChainWdata, $urandom(), 4'(s));
      do_read(RegChainWdata, data, slverr);
      check_eq($sformatf("CHAIN_WDATA after a write with pstrb %04b", 4'(s)), data, chain_wdata_q);
      do_write(RegChainAddr, $urandom(), 4'(s));
      do_read(RegChainAddr, data, slverr);
      check_eq($sformatf("CHAIN_ADDR after a write with pstrb %04b", 4'(s)), data, chain_addr_q);
    end
    do_write(RegCtrl, 32'h0, 4'h0);
    do_read(RegCtrl, data, slverr);
    check_eq("CTRL after a write with pstrb 0000", data, ctrl_q);
    // paddr[1:0] ignored
    for (int unsigned b = 1; b < 4; b++) begin
      do_write(RegChainWdata | b, $urandom(), 4'hF);
      do_read(RegChainWdata | ((b + 1) % 4), data, slverr);
      check_eq($sformatf("CHAIN_WDATA written at +%0d", b), data, chain_wdata_q);
    end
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
    // Beyond the block: each address bit above it, aliases of CTRL and CHAIN_WDATA, random
    for (int unsigned b = BlockAddrW; b < addr_w; b++) begin
      outside.push_back((32'h1 << b) | RegCtrl);
      outside.push_back((32'h1 << b) | RegChainWdata);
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
    mgr.idle_min = 0;
    mgr.idle_max = 3;
    for (int unsigned n = 0; n < num_random; n++) begin
      if ($urandom_range(9) == 0) begin
        addr = eff_addr($urandom());
      end else begin
        addr = 32'($urandom_range(15)) << 2 | 32'($urandom_range(3));
      end
      if ($urandom_range(1) == 1) begin
        data = $urandom();
        // No chain access is started here: go stays low.
        if (!is_outside(addr) && reg_offset(addr) == RegChainCmd) data[0] = 1'b0;
        strb = ($urandom_range(3) == 0) ? 4'($urandom()) : 4'hF;
        do_write(addr, data, strb);
        if (!is_outside(addr) && reg_offset(addr) == RegCtrl) begin
          @(posedge ctl.clk_i);
          check_ctrl_ports("random phase");
        end
        if (!is_outside(addr) && reg_offset(addr) inside {RegChainAddr, RegChainWdata}) begin
          // Both are known once each has been written in full since reset.
          chain_regs_known = chain_regs_known || (strb == 4'hF);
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

  // The bench's chain returns the request word unanswered: the access ends by the time-out.
  task step_chain_smoke();
    bit          [31:0] data;
    bit                 slverr;
    int unsigned        polls;
    do_write(RegChainAddr, chain_addr_value(0, 12'h400), 4'hF);
    do_write(RegChainCmd, 32'h1, 4'hF);
    do_read(RegChainStatus, data, slverr);
    check_eq("CHAIN_STATUS after go", data & 32'hF, 32'h1);
    polls = 0;
    while (data[StatusBusy] && polls < 1000) begin
      do_read(RegChainStatus, data, slverr);
      polls++;
    end
    check_eq("CHAIN_STATUS after the time-out", data, 32'h6);
  endtask

  task run();
    bit [31:0] data;
    bit        slverr;
    reset_dut();
    step_reset_values();
    step_ro_wo();
    step_rw();
    step_errors();
    step_random();
    step_chain_smoke();
    // Reset with every storage field away from its reset value
    do_write(RegCtrl, 32'h0, 4'hF);
    do_write(RegChainAddr, 32'hFFFF_FFFF, 4'hF);
    do_write(RegChainWdata, 32'hFFFF_FFFF, 4'hF);
    @(posedge ctl.clk_i);
    check_ctrl_ports("before reset");
    reset_dut();
    do_read(RegCtrl, data, slverr);
    check_eq("CTRL after a second reset", data, CtrlReset);
    do_read(RegChainStatus, data, slverr);
    check_eq("CHAIN_STATUS after a second reset", data, 32'h0);
    check_ctrl_ports("after a second reset");
    $display("%s: %0d checks, %0d mismatches, %0d APB transfers", name, checks, errors,
             mgr.num_reads + mgr.num_writes);
  endtask

endclass
