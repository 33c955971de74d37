// ori_rel_log_test: unit test of one ori_err_log (reliability specification, "Error log
// node", "Summary chain and interrupts", "Error injection"). The bench drives the event
// inputs, the summary input, the fire inputs and an MI node port emulator, and reads the
// node registers through the node register port; expected values come from
// ori_rel_log_model. Phases:
//   reset values; injection registers (every field written and read back, inj_t outputs,
//   arm cleared by a fire pulse without `every`, kept with it, other ports unaffected);
//   random event bursts on every present port (both sides, several ports and the NI in the
//   same cycle) with every register compared after each burst, random ERR_CLEAR writes and
//   directed same-cycle ties; the summary chain output against summary_i and the flags;
//   the pass-through of 0x000 - 0x1FF to the MI port (or err without an MI); each NI event
//   bit alone (lost_rsp k = 6 and sub_timeout k = 7 among them): its counter, its capture as
//   kind 7 with ERR_CAP_NI, the timeout flag from timeout and sub_timeout and its summary bit,
//   kept by ERR_CLEAR bit 1 and cleared by its write-1-to-clear; ERR_STATUS write-1-to-clear
//   bit by bit (random subsets; ERR_CLEAR bit 0 without effect); the link flag input at
//   ERR_STATUS bit 4, in the error summary and the group bit; the group bit RouterId of the
//   summary chain set exactly while ERR_STATUS is nonzero; unmapped offsets, unaligned
//   offsets and writes of read-only registers answered err without effect; counter
//   saturation and the counter-overflow flag (set again by an event at a saturated counter
//   after its clear, kept by a counter clear); reset under event traffic.
// Registers are read while the event inputs are idle (events are registered on entry, so the
// bench waits a few cycles after the last event).
class ori_rel_log_test;

  localparam int unsigned NumP = ori_pkg::NumPorts;
  localparam int unsigned NumLogPorts = NumP + 1;
  localparam logic [11:0] ErrStatus = 12'h200;
  localparam logic [11:0] ErrClear = 12'h204;
  localparam logic [11:0] ErrCapKind = 12'h208;
  localparam logic [11:0] ErrCapInfo = 12'h20C;
  localparam logic [11:0] ErrCapNi = 12'h210;
  localparam logic [11:0] ErrCntBase = 12'h220;
  localparam logic [11:0] NiCntBase = 12'h2E0;
  localparam logic [11:0] InjBase = 12'h300;

  virtual ori_rel_log_if            vif;
  ori_rel_log_model                 m;
  int unsigned                      cfg_idx;
  int unsigned                      router;
  int unsigned                      node_w;
  int unsigned                      hdr_cw_w;
  int unsigned                      pl_cw_w;
  logic                  [NumP-1:0] port_en;
  bit                               has_ni;
  bit                               has_mi;
  bit                               gen_on;
  int unsigned                      p_evt;  // percent per event source and cycle
  int unsigned                      p_ni;  // percent per cycle of an NI event pulse
  int unsigned                      mi_acc;  // MI accesses seen
  bit                               mi_expect;  // an access to the MI range is open
  ori_pkg::node_req_t               mi_last;
  int                               errors;
  int unsigned                      reads;
  int unsigned                      caps_checked;
  int unsigned                      ovf_seen;
  longint unsigned                  events_driven;

  function new(virtual ori_rel_log_if log_vif, int unsigned cfg_index, int unsigned router_id,
               logic [NumP-1:0] ports, bit ni, bit mi);
    vif           = log_vif;
    cfg_idx       = cfg_index;
    router        = router_id;
    node_w        = ori_tb_flit_pkg::tb_cfg(cfg_index).node_w;
    hdr_cw_w      = ori_tb_flit_pkg::tb_cfg(cfg_index).hdr_cw_w;
    pl_cw_w       = ori_tb_flit_pkg::tb_cfg(cfg_index).pl_cw_w;
    port_en       = ports;
    has_ni        = ni;
    has_mi        = mi;
    m             = new();
    gen_on        = 1'b0;
    p_evt         = 10;
    p_ni          = 5;
    mi_acc        = 0;
    mi_expect     = 1'b0;
    errors        = 0;
    reads         = 0;
    caps_checked  = 0;
    ovf_seen      = 0;
    events_driven = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("rel log test: cycle %0d: %s", vif.cycle, msg);
  endfunction

  task start();
    idle_inputs();
    fork
      generator();
      mi_emulator();
    join_none
  endtask

  function void idle_inputs();
    vif.rtr_hdr_err  <= '0;
    vif.rtr_pl_err   <= '0;
    vif.ni_hdr_err   <= '0;
    vif.ni_pl_err    <= '0;
    vif.ni_evt       <= '0;
    vif.rtr_inj_fire <= '0;
    vif.ni_inj_fire  <= 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Event generation: one cycle of events is drawn, driven for one cycle and given to the model.
  // ------------------------------------------------------------------------------------------
  function ori_pkg::err_evt_t rand_evt(bit pl, int unsigned pct);
    ori_pkg::err_evt_t e;
    e = '0;
    if ($urandom_range(99) >= pct) return e;
    if (pl) begin
      e.kind = ($urandom_range(1) == 0) ? ori_pkg::ErrPlCorr : ori_pkg::ErrPlUncorr;
    end else begin
      unique case ($urandom_range(
          3
      ))
        0:       e.kind = ori_pkg::ErrHdrCorr;
        1:       e.kind = ori_pkg::ErrHdrUncorr;
        2:       e.kind = ori_pkg::ErrRoute;
        default: e.kind = ori_pkg::ErrVcMismatch;
      endcase
    end
    e.vc       = 2'($urandom_range(2));
    e.syndrome = 8'($urandom());
    e.src      = 5'($urandom_range((1 << node_w) - 1));
    e.dst      = 5'($urandom_range((1 << node_w) - 1));
    return e;
  endfunction

  function ori_pkg::ni_evt_t rand_ni(int unsigned pct);
    if ($urandom_range(99) >= pct) return '0;
    return ori_pkg::ni_evt_t'(8'($urandom_range(255, 1)));
  endfunction

  // Drives one cycle of events (visible in the cycle after the calling edge) and steps the model.
  function void drive_cycle(ori_pkg::err_evt_t hdr[NumLogPorts], ori_pkg::err_evt_t pl[NumLogPorts],
                            ori_pkg::ni_evt_t ni);
    for (int p = 0; p < int'(NumP); p++) begin
      if (!port_en[p]) begin
        hdr[p] = '0;
        pl[p]  = '0;
      end
      vif.rtr_hdr_err[p] <= hdr[p];
      vif.rtr_pl_err[p]  <= pl[p];
    end
    if (!has_ni) begin
      hdr[NumP] = '0;
      pl[NumP]  = '0;
      ni        = '0;
    end
    vif.ni_hdr_err <= hdr[NumP];
    vif.ni_pl_err  <= pl[NumP];
    vif.ni_evt     <= ni;
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      if (hdr[p].kind != ori_pkg::ErrNone) events_driven++;
      if (pl[p].kind != ori_pkg::ErrNone) events_driven++;
    end
    m.step(hdr, pl, ni);
  endfunction

  task generator();
    ori_pkg::err_evt_t hdr[NumLogPorts];
    ori_pkg::err_evt_t pl [NumLogPorts];
    forever begin
      @(posedge vif.clk_i);
      if (gen_on) begin
        for (int p = 0; p < int'(NumLogPorts); p++) begin
          hdr[p] = rand_evt(1'b0, p_evt);
          pl[p]  = rand_evt(1'b1, p_evt);
        end
        drive_cycle(hdr, pl, rand_ni(p_ni));
      end else begin
        vif.rtr_hdr_err <= '0;
        vif.rtr_pl_err  <= '0;
        vif.ni_hdr_err  <= '0;
        vif.ni_pl_err   <= '0;
        vif.ni_evt      <= '0;
      end
    end
  endtask

  task burst(int unsigned cycles);
    @(posedge vif.clk_i);
    gen_on = 1'b1;
    repeat (cycles) @(posedge vif.clk_i);
    gen_on = 1'b0;
    repeat (4) @(posedge vif.clk_i);
  endtask

  // ------------------------------------------------------------------------------------------
  // MI node port emulator: answers a request 1 to 3 cycles later with random data and err.
  // ------------------------------------------------------------------------------------------
  ori_pkg::node_rsp_t mi_answer;

  task mi_emulator();
    int unsigned delay;
    vif.mi_rsp <= '0;
    forever begin
      @(posedge vif.clk_i);
      vif.mi_rsp <= '0;
      if (vif.rst_n === 1'b1 && vif.mi_req.req === 1'b1) begin
        mi_acc++;
        mi_last = vif.mi_req;
        if (!has_mi) fail("MI request without an MI");
        if (!mi_expect) fail($sformatf("MI request for offset %h not expected", vif.mi_req.addr));
        mi_answer.ack   = 1'b1;
        mi_answer.err   = 1'($urandom());
        mi_answer.rdata = $urandom();
        delay           = $urandom_range(2);
        repeat (delay) @(posedge vif.clk_i);
        vif.mi_rsp <= mi_answer;
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Node register port
  // ------------------------------------------------------------------------------------------
  task node_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                   output bit err);
    int waited;
    @(posedge vif.clk_i);
    vif.node_req.req   <= 1'b1;
    vif.node_req.write <= write;
    vif.node_req.addr  <= addr;
    vif.node_req.wdata <= wdata;
    @(posedge vif.clk_i);
    vif.node_req.req <= 1'b0;
    waited = 0;
    while (vif.node_rsp.ack !== 1'b1 && waited < 16) begin
      @(posedge vif.clk_i);
      waited++;
    end
    rdata = vif.node_rsp.rdata;
    err   = vif.node_rsp.err;
    if (waited >= 16) begin
      fail($sformatf("node access %s %h: no ack", write ? "write" : "read", addr));
      err = 1'b1;
    end
    @(posedge vif.clk_i);
    if (vif.node_rsp.ack !== 1'b0) fail($sformatf("node access %h: ack longer than a cycle", addr));
  endtask

  task rd(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    node_access(1'b0, addr, '0, rdata, err);
    reads++;
    if (err) fail($sformatf("read %h answered err", addr));
  endtask

  task wr(logic [11:0] addr, logic [31:0] wdata);
    bit          err;
    logic [31:0] unused;
    node_access(1'b1, addr, wdata, unused, err);
    if (err) fail($sformatf("write %h answered err", addr));
  endtask

  function logic [11:0] cnt_addr(int unsigned p, int unsigned k);
    return ErrCntBase + 12'(4 * (8 * p + k));
  endfunction

  // bits[0]: ERR_STATUS written 0xB (capture, overflow and timeout flag, write 1 to clear;
  // the counter-overflow flag kept); bits[1]: ERR_CLEAR bit 1 (counters). Applied to the
  // model.
  task clear(logic [1:0] bits);
    if (bits[0]) clear_status(4'hB);
    if (bits[1]) begin
      wr(ErrClear, 32'h2);
      m.clear_counters();
    end
  endtask

  // ERR_STATUS written with bits (write 1 to clear each); the bits above, the read-only link
  // bit among them, are written random and change nothing.
  task clear_status(logic [3:0] bits);
    wr(ErrStatus, {28'($urandom()), bits});
    m.clear_status(bits);
  endtask

  // Every status, capture and counter register against the model.
  task check_regs(string where, bit check_sat = 1'b1);
    logic                    [31:0] d;
    bit                             ok;
    ori_rel_log_model::cap_t        got;
    rd(ErrStatus, d);
    if (d !== {27'h0, vif.link_flag, m.timeout, (check_sat ? m.cnt_ovf : d[2]), m.overflow,
               m.cap_valid}) begin
      fail($sformatf(
           "%s: ERR_STATUS %h, expected captured %0d overflow %0d counter overflow %0d %s",
           where,
           d,
           m.cap_valid,
           m.overflow,
           m.cnt_ovf,
           $sformatf(
               "timeout %0d link %0d", m.timeout, vif.link_flag
           )
           ));
    end
    if (m.overflow) ovf_seen++;
    if (m.cap_valid) begin
      caps_checked++;
      rd(ErrCapKind, d);
      got      = '0;
      got.kind = d[2:0];
      got.port = d[6:4];
      got.vc   = d[9:8];
      rd(ErrCapInfo, d);
      got.syndrome = d[7:0];
      got.src      = d[20:16];
      got.dst      = d[28:24];
      rd(ErrCapNi, d);
      got.ni = d[7:0];
      ok     = 1'b0;
      foreach (m.cap_ok[i]) begin
        if (m.cap_ok[i].kind == 3'd7) begin
          if (got.kind == 3'd7 && ((got.ni ^ m.cap_ok[i].ni) & 8'(m.CapNiMask)) == 0) ok = 1'b1;
        end else if (got == m.cap_ok[i]) begin
          ok = 1'b1;
        end
      end
      if (!ok) begin
        fail($sformatf(
             {
               "%s: capture kind %0d port %0d vc %0d syndrome %h src %0d dst %0d ni %b; expected",
               " kind %0d port %0d vc %0d syndrome %h src %0d dst %0d ni %b%s"
             },
             where,
             got.kind,
             got.port,
             got.vc,
             got.syndrome,
             got.src,
             got.dst,
             got.ni,
             m.cap_ok[0].kind,
             m.cap_ok[0].port,
             m.cap_ok[0].vc,
             m.cap_ok[0].syndrome,
             m.cap_ok[0].src,
             m.cap_ok[0].dst,
             m.cap_ok[0].ni,
             (m.cap_ok.size() > 1) ? " (or another event of that port)" : ""
             ));
      end
    end
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      for (int k = 0; k < int'(ori_rel_log_model::NumKinds); k++) begin
        rd(cnt_addr(p, k), d);
        if (d !== 32'(m.cnt[p][k])) begin
          fail($sformatf(
               "%s: counter port %0d kind %0d reads %0d, expected %0d", where, p, k, d, m.cnt[p][k]
               ));
        end
      end
    end
    for (int k = 0; k < int'(ori_rel_log_model::NumNiEvt); k++) begin
      rd(NiCntBase + 12'(4 * k), d);
      if (d !== 32'(m.ni_cnt[k])) begin
        fail($sformatf("%s: NI event counter %0d reads %0d, expected %0d", where, k, d, m.ni_cnt[k]
             ));
      end
    end
  endtask

  // summary_o, one cycle after summary_i, is summary_i OR {group bit RouterId while ERR_STATUS
  // is nonzero, timeout flag, error flag (captured, overflow, counter overflow, link)}.
  function logic [ori_pkg::MaxRouters+1:0] rand_summary();
    logic [ori_pkg::MaxRouters-1:0] g;
    g = ($urandom_range(1) == 1) ? ori_pkg::MaxRouters'($urandom()) : '0;
    return {g, 2'($urandom())};
  endfunction

  task check_summary(string where, int unsigned cycles);
    logic [ori_pkg::MaxRouters+1:0] prev_in;
    logic [ori_pkg::MaxRouters+1:0] flags;
    logic [ori_pkg::MaxRouters+1:0] want;
    bit                             nonzero;
    nonzero = m.cap_valid | m.overflow | m.cnt_ovf | m.timeout | vif.link_flag;
    flags = {
      (nonzero ? (ori_pkg::MaxRouters'(1) << router) : ori_pkg::MaxRouters'(0)),
      m.timeout,
      m.cap_valid | m.overflow | m.cnt_ovf | vif.link_flag
    };
    @(posedge vif.clk_i);
    vif.summary_in <= rand_summary();
    @(posedge vif.clk_i);
    for (int unsigned i = 0; i < cycles; i++) begin
      prev_in = vif.summary_in;
      vif.summary_in <= rand_summary();
      @(posedge vif.clk_i);
      want = prev_in | flags;
      if (vif.summary_out !== want) begin
        fail($sformatf(
             "%s: summary_o %b after summary_i %b with flags %b, expected %b",
             where,
             vif.summary_out,
             prev_in,
             flags,
             want
             ));
      end
    end
    vif.summary_in <= '0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Injection registers
  // ------------------------------------------------------------------------------------------
  function bit inj_present(int unsigned p);
    return (p < NumP) ? port_en[p] : has_ni;
  endfunction

  function ori_pkg::inj_t inj_out(int unsigned p);
    return (p < NumP) ? vif.rtr_inj[p] : vif.ni_inj;
  endfunction

  task pulse_fire(int unsigned p);
    @(posedge vif.clk_i);
    if (p < NumP) vif.rtr_inj_fire[p] <= 1'b1;
    else vif.ni_inj_fire <= 1'b1;
    @(posedge vif.clk_i);
    vif.rtr_inj_fire <= '0;
    vif.ni_inj_fire  <= 1'b0;
    // The node clears arm on the fire pulse: low in the cycle after the pulse.
    @(posedge vif.clk_i);
  endtask

  // Mask bits within the configuration's codeword widths: the specification leaves the
  // register bits beyond them open (the units ignore them), so they are not compared.
  function logic [31:0] mask_bits(int unsigned i);
    int unsigned w;
    int unsigned lo;
    if (i == 0) w = hdr_cw_w;
    else begin
      lo = 32 * (i - 1);
      w  = (pl_cw_w <= lo) ? 0 : ((pl_cw_w - lo >= 32) ? 32 : pl_cw_w - lo);
    end
    return (w >= 32) ? 32'hFFFF_FFFF : ((32'd1 << w) - 1);
  endfunction

  task check_inj(int unsigned p, logic [31:0] ctrl, logic [31:0] mask[5], string where);
    logic          [31:0] d;
    logic          [31:0] o_word;
    ori_pkg::inj_t        o;
    rd(InjBase + 12'(32 * p), d);
    if (d[3:0] !== ctrl[3:0])
      fail($sformatf("%s: INJ_CTRL[%0d] reads %h, expected %h", where, p, d[3:0], ctrl[3:0]));
    for (int i = 0; i < 5; i++) begin
      rd(InjBase + 12'(32 * p + 4 + 4 * i), d);
      if ((d & mask_bits(i)) !== (mask[i] & mask_bits(i))) begin
        fail($sformatf(
             "%s: injection port %0d register %h reads %h, expected %h in bits %h",
             where,
             p,
             InjBase + 12'(32 * p + 4 + 4 * i),
             d,
             mask[i],
             mask_bits(
                 i
             )
             ));
      end
    end
    o = inj_out(p);
    if (o.arm !== ctrl[0] || o.vc !== ctrl[3:2]) begin
      fail($sformatf(
           "%s: inj_t of port %0d arm %b vc %0d, INJ_CTRL %h", where, p, o.arm, o.vc, ctrl[3:0]));
    end
    for (int i = 0; i < 5; i++) begin
      o_word = (i == 0) ? o.hdr_mask : o.pl_mask[32*(i-1)+:32];
      if ((o_word & mask_bits(i)) !== (mask[i] & mask_bits(i))) begin
        fail($sformatf(
             "%s: inj_t of port %0d mask word %0d %h, register %h in bits %h",
             where,
             p,
             i,
             o_word,
             mask[i],
             mask_bits(
                 i
             )
             ));
      end
    end
  endtask

  task phase_inj();
    logic [31:0] ctrl[NumLogPorts];
    logic [31:0] mask[NumLogPorts] [5];
    logic [31:0] mk  [          5];
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      if (!inj_present(p)) continue;
      for (int round = 0; round < 3; round++) begin
        ctrl[p] = {28'($urandom()), 2'($urandom_range(2)), 1'($urandom()), 1'b0};
        for (int i = 0; i < 5; i++) mask[p][i] = $urandom();
        wr(InjBase + 12'(32 * p), ctrl[p]);
        for (int i = 0; i < 5; i++) wr(InjBase + 12'(32 * p + 4 + 4 * i), mask[p][i]);
        ctrl[p][31:4] = '0;
        mk            = mask[p];
        check_inj(p, ctrl[p], mk, $sformatf("inj write round %0d", round));
      end
    end
    // Arm without every: a fire pulse clears arm; with every it stays. Other ports keep theirs.
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      if (!inj_present(p)) continue;
      for (int every = 0; every < 2; every++) begin
        ctrl[p] = {28'h0, 2'($urandom_range(2)), 1'(every), 1'b1};
        wr(InjBase + 12'(32 * p), ctrl[p]);
        mk = mask[p];
        check_inj(p, ctrl[p], mk, "armed");
        pulse_fire(p);
        if (inj_out(p).arm !== 1'(every)) begin
          fail($sformatf(
               "port %0d: inj_t arm %b in the cycle after a fire pulse with every %0d",
               p,
               inj_out(
                   p
               ).arm,
               every
               ));
        end
        if (every == 0) ctrl[p][0] = 1'b0;
        check_inj(p, ctrl[p], mk, $sformatf("after fire, every %0d", every));
        for (int q = 0; q < int'(NumLogPorts); q++) begin
          if (q != p && inj_present(q)) begin
            mk = mask[q];
            check_inj(q, ctrl[q], mk, $sformatf("port %0d after a fire on port %0d", q, p));
          end
        end
      end
      // Leave it armed with every, for the next ports' checks.
    end
    // Disarm all.
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      if (inj_present(p)) wr(InjBase + 12'(32 * p), 32'h0);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed same-cycle ties: capturing events on several ports in one cycle.
  // ------------------------------------------------------------------------------------------
  task phase_ties(int n);
    ori_pkg::err_evt_t hdr[NumLogPorts];
    ori_pkg::err_evt_t pl [NumLogPorts];
    for (int i = 0; i < n; i++) begin
      clear(2'b01);
      check_regs("before tie");
      @(posedge vif.clk_i);
      for (int p = 0; p < int'(NumLogPorts); p++) begin
        hdr[p] = rand_evt(1'b0, 60);
        pl[p]  = rand_evt(1'b1, 60);
      end
      drive_cycle(hdr, pl, rand_ni(30));
      @(posedge vif.clk_i);
      idle_inputs();
      repeat (4) @(posedge vif.clk_i);
      check_regs($sformatf("tie %0d", i));
    end
  endtask

  task phase_random(int n);
    for (int i = 0; i < n; i++) begin
      p_evt = $urandom_range(30, 1);
      p_ni  = $urandom_range(10);
      burst($urandom_range(300, 20));
      check_regs($sformatf("burst %0d", i));
      if (i % 4 == 1) check_summary($sformatf("burst %0d", i), 16);
      unique case ($urandom_range(
          4
      ))
        0: ;
        1: clear(2'b01);
        2: clear(2'b10);
        3: clear(2'b11);
        default: begin
          // A random subset of ERR_STATUS bits, or ERR_CLEAR bit 0 (no effect)
          if ($urandom_range(3) == 0) wr(ErrClear, 32'h1);
          else clear_status(4'($urandom()));
        end
      endcase
      check_regs($sformatf("burst %0d after clear", i));
    end
    clear(2'b11);
    check_regs("all cleared");
    check_summary("all cleared", 16);
  endtask

  // ------------------------------------------------------------------------------------------
  // Each NI event bit alone, then lost_rsp and sub_timeout together with the others
  // ------------------------------------------------------------------------------------------
  task ni_pulse(ori_pkg::ni_evt_t ni);
    ori_pkg::err_evt_t hdr[NumLogPorts];
    ori_pkg::err_evt_t pl [NumLogPorts];
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      hdr[p] = '0;
      pl[p]  = '0;
    end
    @(posedge vif.clk_i);
    drive_cycle(hdr, pl, ni);
    @(posedge vif.clk_i);
    idle_inputs();
    repeat (4) @(posedge vif.clk_i);
  endtask

  task phase_ni_bits();
    logic  [31:0] d;
    string        what;
    clear(2'b11);
    for (int k = 0; k < int'(ori_rel_log_model::NumNiEvt); k++) begin
      what = $sformatf("NI event bit %0d alone", k);
      // Unsigned, so that bit 7 is not sign-extended into the AXI5 bits 8 and 9.
      ni_pulse(ori_pkg::ni_evt_t'(8'(32'd1 << k)));
      check_regs(what);
      check_summary(what, 4);
      rd(ErrCapKind, d);
      if (has_ni && ((32'(1 << k) & m.CapNiMask) != 0)) begin
        if (d[2:0] !== 3'd7) fail($sformatf("%s: ERR_CAP_KIND %h, expected kind 7", what, d));
        rd(ErrCapNi, d);
        if (d !== 32'(1 << k)) fail($sformatf("%s: ERR_CAP_NI %h", what, d));
      end
      // The timeout flag (timeout, sub_timeout) survives a counter clear, not a capture clear.
      clear(2'b10);
      check_regs({what, ", counters cleared"});
      check_summary({what, ", counters cleared"}, 4);
      clear(2'b01);
      check_regs({what, ", capture cleared"});
      check_summary({what, ", capture cleared"}, 4);
    end
    // sub_timeout while a capture is held: overflow and the timeout flag, capture kept
    ni_pulse(ori_pkg::ni_evt_t'(8'h40));
    ni_pulse(ori_pkg::ni_evt_t'(8'h80));
    check_regs("sub_timeout after a lost_rsp capture");
    check_summary("sub_timeout after a lost_rsp capture", 4);
    // Both new bits with decerr and proto_err in one cycle: one capture of the capturing bits
    clear(2'b11);
    ni_pulse(ori_pkg::ni_evt_t'(8'hCC));
    check_regs("lost_rsp, sub_timeout, proto_err and decerr in one cycle");
    clear(2'b11);
    check_regs("NI event bits cleared");
  endtask

  // ------------------------------------------------------------------------------------------
  // Offsets that are not registers: err, without effect
  // ------------------------------------------------------------------------------------------
  task phase_unmapped();
    logic [31:0] d;
    bit          err;
    logic [11:0] bad [$];
    logic [11:0] ro  [$];
    // 0x3C0 and 0x3C4 are the NI event counters 8 and 9 (the AXI5 events); 0x3C8 up unmapped.
    bad = '{12'h214, 12'h218, 12'h21C, 12'h201, 12'h2FE, 12'h3C8, 12'h3FC};
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      bad.push_back(ErrCntBase + 12'(32 * p + 24));
      bad.push_back(ErrCntBase + 12'(32 * p + 28));
      bad.push_back(InjBase + 12'(32 * p + 24));
      bad.push_back(InjBase + 12'(32 * p + 28));
    end
    ro = '{
        ErrCapKind,
        ErrCapInfo,
        ErrCapNi,
        NiCntBase + 12'h18,
        NiCntBase + 12'h1C,
        12'h3C0,
        12'h3C4,
        cnt_addr(2, 1)
    };
    foreach (bad[i]) begin
      node_access(1'b0, bad[i], '0, d, err);
      if (!err) fail($sformatf("read of offset %h: no err", bad[i]));
      node_access(1'b1, bad[i], $urandom(), d, err);
      if (!err) fail($sformatf("write of offset %h: no err", bad[i]));
    end
    foreach (ro[i]) begin
      node_access(1'b1, ro[i], 32'hFFFF_FFFF, d, err);
      if (!err) fail($sformatf("write of the read-only offset %h: no err", ro[i]));
    end
    check_regs("after accesses to offsets that are not registers");
  endtask

  // ------------------------------------------------------------------------------------------
  // Pass-through of 0x000 - 0x1FF
  // ------------------------------------------------------------------------------------------
  task phase_mi(int n);
    logic        [31:0] rdata;
    bit                 err;
    logic        [11:0] addr;
    bit                 write;
    logic        [31:0] wdata;
    int unsigned        acc0;
    for (int i = 0; i < n; i++) begin
      addr      = 12'($urandom_range(12'h1FC)) & 12'h1FC;
      write     = 1'($urandom());
      wdata     = $urandom();
      acc0      = mi_acc;
      mi_expect = has_mi;
      node_access(write, addr, wdata, rdata, err);
      repeat (2) @(posedge vif.clk_i);
      mi_expect = 1'b0;
      if (has_mi) begin
        if (mi_acc != acc0 + 1) begin
          fail($sformatf("offset %h: %0d MI requests, expected 1", addr, mi_acc - acc0));
        end else begin
          if (mi_last.write !== write || mi_last.addr !== addr ||
              (write && mi_last.wdata !== wdata))
            fail($sformatf(
                 "offset %h: MI request write %b addr %h wdata %h",
                 addr,
                 mi_last.write,
                 mi_last.addr,
                 mi_last.wdata
                 ));
          if (err !== mi_answer.err || (!write && !err && rdata !== mi_answer.rdata))
            fail($sformatf(
                 "offset %h: response err %b rdata %h, MI answered err %b rdata %h",
                 addr,
                 err,
                 rdata,
                 mi_answer.err,
                 mi_answer.rdata
                 ));
        end
      end else begin
        if (!err) fail($sformatf("offset %h without an MI: no err", addr));
        if (mi_acc != acc0) fail($sformatf("offset %h without an MI: MI request", addr));
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Saturation: every counter of the present ports and the NI counters driven past 0xFFFF.
  // ------------------------------------------------------------------------------------------
  task sat_cycles(int unsigned cycles);
    ori_pkg::err_evt_t hdr[NumLogPorts];
    ori_pkg::err_evt_t pl [NumLogPorts];
    ori_pkg::ni_evt_t  ni;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge vif.clk_i);
      for (int p = 0; p < int'(NumLogPorts); p++) begin
        hdr[p] = rand_evt(1'b0, 100);
        pl[p] = rand_evt(1'b1, 100);
        // Kinds in turn so that every kind of every port reaches the same count.
        hdr[p].kind = (i % 4 == 0) ? ori_pkg::ErrHdrCorr : (i % 4 == 1) ? ori_pkg::ErrHdrUncorr :
            (i % 4 == 2) ? ori_pkg::ErrRoute : ori_pkg::ErrVcMismatch;
        pl[p].kind = (i % 2 == 0) ? ori_pkg::ErrPlCorr : ori_pkg::ErrPlUncorr;
      end
      ni = ori_pkg::ni_evt_t'(8'hFF);
      drive_cycle(hdr, pl, ni);
    end
    @(posedge vif.clk_i);
    idle_inputs();
    repeat (4) @(posedge vif.clk_i);
  endtask

  // The counter-overflow flag (reliability specification, "Error log node"): set by the event
  // that brings a counter to 0xFFFF; later events of a saturated counter are not counted and
  // do not set it again, so a clear of the flag while the counters are saturated lasts.
  task phase_sat();
    clear(2'b11);
    clear_status(4'h4);
    // Header kinds each get a quarter of the cycles, payload kinds a half, NI kinds all.
    sat_cycles(32'hFFF0);  // NI counters at 0xFFF0, payload kinds 0x7FF8, header kinds 0x3FFC
    check_regs("NI counters at 0xFFF0");
    check_sat_bit(1'b0, "every counter below 0xFFFF");
    sat_cycles(4 * 32'hFFFF + 40 - 32'hFFF0);
    check_regs("saturated");
    check_sat_bit(1'b1, "counters saturated");
    check_summary("counters saturated", 4);
    clear_status(4'h4);
    check_regs("counter overflow cleared, counters still saturated");
    check_sat_bit(1'b0, "counter overflow cleared");
    check_summary("counter overflow cleared", 4);
    sat_cycles(1);
    check_regs("one more event at the saturated counters");
    check_sat_bit(1'b0, "events at saturated counters do not set the flag again");
    clear(2'b10);
    check_regs("counters cleared after saturation");
    check_sat_bit(1'b0, "counters cleared, the flag still clear");
    clear_status(4'h4);
    check_regs("counters and flag cleared");
    check_summary("counters and flag cleared", 4);
  endtask

  // The link log's flag (ERR_STATUS bit 4, read-only): in ERR_STATUS, the error summary and the
  // group bit; a write of ERR_STATUS does not change it.
  task phase_link();
    clear(2'b11);
    clear_status(4'hF);
    for (int unsigned i = 0; i < 4; i++) begin
      @(posedge vif.clk_i);
      vif.link_flag <= i[0];
      repeat (3) @(posedge vif.clk_i);
      check_regs($sformatf("link flag %0d", i[0]));
      check_summary($sformatf("link flag %0d", i[0]), 4);
      clear_status(4'hF);
      check_regs($sformatf("link flag %0d, ERR_STATUS written ones", i[0]));
    end
    @(posedge vif.clk_i);
    vif.link_flag <= 1'b0;
    repeat (3) @(posedge vif.clk_i);
    check_regs("link flag low again");
  endtask

  task check_sat_bit(bit want, string where);
    logic [31:0] d;
    rd(ErrStatus, d);
    if (d[2] !== want) fail($sformatf("%s: ERR_STATUS[2] %b, expected %b", where, d[2], want));
  endtask

  // One event of kind at log port p (header side for header kinds, payload side for payload
  // kinds; both sides with kind on both), driven for one cycle, then the inputs idle.
  task one_event(int unsigned p, ori_pkg::err_type_e kind, bit both = 1'b0);
    ori_pkg::err_evt_t hdr[NumLogPorts];
    ori_pkg::err_evt_t pl [NumLogPorts];
    for (int q = 0; q < int'(NumLogPorts); q++) begin
      hdr[q] = '0;
      pl[q]  = '0;
    end
    if (both || !(kind inside {ori_pkg::ErrPlCorr, ori_pkg::ErrPlUncorr})) begin
      hdr[p]      = rand_evt(1'b0, 100);
      hdr[p].kind = kind;
    end
    if (both || kind inside {ori_pkg::ErrPlCorr, ori_pkg::ErrPlUncorr}) begin
      pl[p]      = rand_evt(1'b1, 100);
      pl[p].kind = kind;
    end
    @(posedge vif.clk_i);
    drive_cycle(hdr, pl, '0);
    @(posedge vif.clk_i);
    idle_inputs();
  endtask

  // The first present log port.
  function int unsigned first_port();
    for (int p = 0; p < int'(NumP); p++) if (port_en[p]) return p;
    return NumP;
  endfunction

  // The write-1-to-clear race of the interrupt service (reliability specification, "Error log
  // node": the service writes back the ERR_STATUS value it read, so an event that set a bit
  // after that read stays pending): a capture is held; ERR_STATUS is read; a capturing event
  // is driven d cycles from the start of the write-back of the value read (d = -4 .. 4, so it
  // reaches the log before, in and after the cycle of the clear); then ERR_STATUS must be
  // nonzero, with overflow (the
  // event met the held capture) or captured (it came after the clear and was captured
  // afresh), the event counted, the error summary and the group bit still set; a second
  // read and write-back (the next service) leaves ERR_STATUS zero and the summary clear. The
  // same with a timeout pulse: one before the clear merges with the flag read and stays
  // pending as overflow only (the timeout summary falls), one after it sets the flag again.
  task phase_race();
    logic        [31:0] st;
    logic        [31:0] st2;
    logic        [31:0] c0;
    logic        [31:0] c1;
    int unsigned        p;
    int unsigned        n_ovf;
    int unsigned        n_fresh;
    p       = first_port();
    n_ovf   = 0;
    n_fresh = 0;
    // The event is driven d cycles after the write-back starts (d < 0: before it), so that it
    // reaches the log before, in and after the cycle of the clear.
    for (int d = -4; d < 5; d++) begin
      string what;
      what = $sformatf("race, event %0d cycles from the start of the write-back", d);
      clear(2'b11);
      clear_status(4'hF);
      m.reset();
      one_event(p, ori_pkg::ErrHdrUncorr);
      repeat (4) @(posedge vif.clk_i);
      check_regs({what, ": capture held"});
      rd(cnt_addr(p, int'(ori_pkg::ErrHdrUncorr) - 1), c0);
      rd(ErrStatus, st);
      if (st !== 32'h1) fail($sformatf("%s: ERR_STATUS %h before the write-back", what, st));
      fork
        begin
          if (d < 0) repeat (-d) @(posedge vif.clk_i);
          wr(ErrStatus, st);
        end
        begin
          if (d > 0) repeat (d) @(posedge vif.clk_i);
          one_event(p, ori_pkg::ErrHdrUncorr);
        end
      join
      repeat (4) @(posedge vif.clk_i);
      rd(ErrStatus, st2);
      rd(cnt_addr(p, int'(ori_pkg::ErrHdrUncorr) - 1), c1);
      if (c1 !== c0 + 1) fail($sformatf("%s: counter %0d, before %0d", what, c1, c0));
      if (st2 === 32'h2) n_ovf++;
      else if (st2 === 32'h1) n_fresh++;
      else fail($sformatf("%s: ERR_STATUS %h after the write-back, the event lost", what, st2));
      check_summary_raw(what, 1'b1, 1'b0, 1'b1);
      // The next service: read, write back, nothing left.
      rd(ErrStatus, st);
      wr(ErrStatus, st);
      repeat (4) @(posedge vif.clk_i);
      rd(ErrStatus, st2);
      if (st2 !== 32'h0) fail($sformatf("%s: ERR_STATUS %h after the second service", what, st2));
      check_summary_raw({what, ", serviced"}, 1'b0, 1'b0, 1'b0);
    end
    $display("rel log test: race: %0d events kept as overflow, %0d captured after the clear",
             n_ovf, n_fresh);
    if (n_ovf == 0 || n_fresh == 0) begin
      fail($sformatf(
           "race: %0d overflow and %0d fresh-capture outcomes, both expected", n_ovf, n_fresh));
    end
    // The timeout flag: an NI timeout pulse while the service writes back the flag it read.
    if (has_ni) begin
      int unsigned n_merged;
      int unsigned n_kept;
      n_merged = 0;
      n_kept   = 0;
      for (int d = -4; d < 5; d++) begin
        string what;
        what = $sformatf("race, timeout pulse %0d cycles from the start of the write-back", d);
        ni_pulse(ori_pkg::ni_evt_t'(8'h20));
        rd(ErrStatus, st);
        fork
          begin
            if (d < 0) repeat (-d) @(posedge vif.clk_i);
            wr(ErrStatus, st);
          end
          begin
            if (d > 0) repeat (d) @(posedge vif.clk_i);
            ni_pulse(ori_pkg::ni_evt_t'(8'h20));
          end
        join
        repeat (4) @(posedge vif.clk_i);
        rd(ErrStatus, st2);
        // A pulse that meets the timeout flag before the clear merges with it (one bit cannot
        // hold two events) and the write-back clears it; the pulse then stays pending as the
        // overflow of the held capture only (error summary, not the timeout summary). A pulse
        // after the clear sets the flag again and is captured afresh.
        if (st2 === 32'h2) n_merged++;
        else if (st2 === 32'h9) n_kept++;
        else fail($sformatf("%s: ERR_STATUS %h after the write-back", what, st2));
        check_summary_raw(what, 1'b1, st2[3], 1'b1);
        rd(ErrStatus, st);
        wr(ErrStatus, st);
        repeat (4) @(posedge vif.clk_i);
        rd(ErrStatus, st2);
        if (st2 !== 32'h0) fail($sformatf("%s: ERR_STATUS %h after the second service", what, st2));
      end
      $display("rel log test: timeout race: %0d pulses merged with the flag read (pending as %s",
               n_merged, $sformatf("overflow only), %0d kept as a new timeout flag", n_kept));
      if (n_merged == 0 || n_kept == 0) fail("timeout race: both outcomes expected");
    end
    // The model is behind the design's exact cycles here: both cleared and reset to agree.
    clear(2'b11);
    clear_status(4'hF);
    m.reset();
    check_regs("after the race phase");
  endtask

  // summary_o with summary_i zero: {group bit, timeout, error} as given.
  task check_summary_raw(string where, bit error, bit timeout, bit group);
    logic [ori_pkg::MaxRouters+1:0] want;
    @(posedge vif.clk_i);
    vif.summary_in <= '0;
    repeat (3) @(posedge vif.clk_i);
    want = {
      (group ? (ori_pkg::MaxRouters'(1) << router) : ori_pkg::MaxRouters'(0)), timeout, error
    };
    if (vif.summary_out !== want) begin
      fail($sformatf("%s: summary_o %h, expected %h", where, vif.summary_out, want));
    end
  endtask

  // Error counter saturation, one counter at a time (reliability specification, "Error log
  // node"; values from the model's counter step): a counter driven to 0xFFFE leaves the
  // counter-overflow flag clear; the next event reaches 0xFFFF and sets it; a counter clear
  // zeroes every counter and keeps the flag, its write-1-to-clear clears it; (route-error
  // counter) driven to 0xFFFF once more it sets the flag again; its write-1-to-clear clears it
  // while the counter stays at 0xFFFF, and a further event neither wraps the counter nor sets
  // the flag. For a header kind, a payload kind, two events of
  // one kind in one cycle (header and payload side) from 0xFFFD and 0xFFFC, and an NI event
  // counter.
  task phase_sat_directed();
    int unsigned p;
    p = first_port();
    sat_one(p, ori_pkg::ErrRoute, 1'b0, "route errors", 1'b1);
    sat_one(p, ori_pkg::ErrPlCorr, 1'b0, "corrected payloads");
    sat_one(p, ori_pkg::ErrVcMismatch, 1'b1, "VC mismatches, two per cycle");
    if (has_ni) sat_one(NumP, ori_pkg::ErrHdrCorr, 1'b0, "corrected headers at the NI port");
    check_regs("after the saturation phase");
  endtask

  task sat_one(int unsigned p, ori_pkg::err_type_e kind, bit both, string what, bit again = 1'b0);
    logic        [31:0] d;
    int unsigned        target;
    clear(2'b11);
    clear_status(4'hF);
    // Up to 0xFFFE (0xFFFD or 0xFFFC for two events a cycle): one event of the kind a cycle.
    target = both ? 32'hFFFC : 32'hFFFE;
    while (m.cnt[p][int'(kind)-1] < target) begin
      one_event(p, kind, both && (m.cnt[p][int'(kind)-1] + 2 <= target));
    end
    repeat (4) @(posedge vif.clk_i);
    clear_status(4'hB);  // the captures of the capturing kinds, not the counter overflow
    check_regs({what, ": below 0xFFFF"});
    if (m.cnt_ovf) fail({what, ": the model set counter overflow below 0xFFFF"});
    one_event(p, kind, both);
    repeat (4) @(posedge vif.clk_i);
    check_regs({what, both ? ": two events at 0xFFFC" : ": 0xFFFF reached"});
    if (both) begin
      // 0xFFFE now: the next two reach 0xFFFF (one of them is lost to saturation).
      one_event(p, kind, 1'b1);
      repeat (4) @(posedge vif.clk_i);
      check_regs({what, ": two events at 0xFFFE"});
    end
    rd(cnt_addr(p, int'(kind) - 1), d);
    if (d !== 32'hFFFF) fail($sformatf("%s: counter %h, expected 0xFFFF", what, d));
    check_sat_bit(1'b1, {what, ": at 0xFFFF"});
    clear(2'b10);
    check_regs({what, ": counters cleared"});
    check_sat_bit(1'b1, {what, ": counters cleared, flag kept"});
    clear_status(4'h4);
    check_sat_bit(1'b0, {what, ": flag cleared"});
    if (!again) begin
      clear_status(4'hF);
      rd(ErrStatus, d);
      if (d !== 32'h0) fail($sformatf("%s: ERR_STATUS %h after every clear", what, d));
      return;
    end
    // Once more to 0xFFFF, one event a cycle.
    while (m.cnt[p][int'(kind)-1] < 32'hFFFF) one_event(p, kind, 1'b0);
    repeat (4) @(posedge vif.clk_i);
    check_regs({what, ": 0xFFFF reached again"});
    check_sat_bit(1'b1, {what, ": 0xFFFF reached again"});
    clear_status(4'h4);
    check_sat_bit(1'b0, {what, ": flag cleared at 0xFFFF"});
    check_regs({what, ": flag cleared at 0xFFFF"});
    one_event(p, kind, both);
    repeat (4) @(posedge vif.clk_i);
    check_regs({what, ": an event at 0xFFFF"});
    check_sat_bit(1'b0, {what, ": an event at 0xFFFF sets no flag"});
    clear_status(4'hF);
    rd(ErrStatus, d);
    if (d !== 32'h0) fail($sformatf("%s: ERR_STATUS %h after every clear", what, d));
  endtask

  task reset_dut(int n);
    @(posedge vif.clk_i);
    vif.rst_n <= 1'b0;
    repeat (n) @(posedge vif.clk_i);
    m.reset();
    vif.rst_n <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
  endtask

  task run();
    string phases;
    if ($value$plusargs("rel_log_phases=%s", phases)) begin
      check_regs("after reset");
      if (phases == "race") phase_race();
      else if (phases == "sat") phase_sat_directed();
      else fail($sformatf("unknown +rel_log_phases=%s", phases));
      $display("rel log test: phases %s, %0d events driven, %0d register reads", phases,
               events_driven, reads);
      return;
    end
    check_regs("after reset");
    check_summary("after reset", 8);
    phase_inj();
    phase_random(24);
    phase_ties(16);
    phase_mi(24);
    phase_ni_bits();
    phase_link();
    phase_unmapped();
    // Reset under event traffic: every register returns to its reset value.
    p_evt  = 20;
    p_ni   = 10;
    gen_on = 1'b1;
    repeat (100) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.rst_n <= 1'b0;
    gen_on = 1'b0;
    repeat (3) @(posedge vif.clk_i);
    m.reset();
    vif.rst_n <= 1'b1;
    repeat (4) @(posedge vif.clk_i);
    check_regs("after reset under traffic");
    for (int p = 0; p < int'(NumLogPorts); p++) begin
      if (inj_present(p) && inj_out(p).arm !== 1'b0)
        fail($sformatf("port %0d armed after reset", p));
    end
    phase_sat();
    $display("%s", $sformatf(
                       {"rel log test: %0d events driven, %0d register reads, %0d captures and %0d",
                        " overflows checked, %0d MI accesses"}, events_driven, reads, caps_checked,
                         ovf_seen, mi_acc));
  endtask

endclass
