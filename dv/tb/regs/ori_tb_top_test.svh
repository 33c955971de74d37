// ori_tb_top_test: the status chain of a whole fabric (ori_noc_edge or ori_noc_hub) over its
// APB4 port, through the APB clock-domain crossing (register specification, "Status chain";
// router specification, "Node registers"; AXI network interface specification, "Address
// decode"). Steps:
//   ID, VERSION and the configuration readback through the crossing
//   every MI region register (16 regions x base, limit, {enable, dest}) at every MI router:
//     reset value (the configuration's reset address map), write and read back with an SI
//     destination; in every region a destination that is not an SI (an MI or a router
//     without an endpoint) answered err and not applied; in one region per MI a destination
//     beyond the router count answered err and not applied, and the reset values written
//     back (answered err where the reset destination is not an SI)
//   up-down fabrics: every route-table entry of every router: reset value from the C++ model
//     (ori_model_table_entry) with its parity bit, write and read back, the parity-injection
//     bit (inverted parity, parity error flag), entry restored; entries beyond the router
//     count answered err. Dimension-order fabrics: table offsets answered err at every router
//   NI offsets at SI routers and routers without an endpoint, offsets from 0xC00 up (with the
//     link layer: the link-layer log's unmapped offsets), and
//     node indices with no stop (the request returns unanswered) answered err
//   the new global registers through the crossing: SI_TIMEOUT_LIMIT, CNT_CTRL, QUIESCE_REQ
//     and QUIESCE_ACK reset values and read/write (QUIESCE_ACK ignores writes)
//   the counter node of every router position (register specification, "Performance
//     counters"): every register of 0x800 - 0x8A8 read (zero with the AXI ports idle, except
//     GATED_CYCLES), NI_CTRL written and read zero, every unmapped word, offsets +1 .. +3
//     (the aligned register: paddr[1:0] select nothing) and
//     writes of read-only registers answered err; GATED_CYCLES of every router counting up
//     while the idle router's clock is gated, held by CNT_CTRL.freeze, by enable low and by
//     CTRL.clkgate_en low, zeroed by CNT_CTRL.clear (frozen: reads 0; counting: restarts)
//   quiesce of every endpoint in turn and of all at once through QUIESCE_REQ: QUIESCE_ACK of
//     that endpoint only, NI_STATUS {quiesce_ack, quiesce_req} at its router position, both
//     falling after the request is cleared; bits from CFG_EP.endpoints up stored, ack 0
// kind[r] (0 none, 1 MI, 2 SI) and the reset map are the bench's, typed from the
// architecture's configuration table; cfg_idx names the model's configuration.
class ori_tb_top_test;

  string                     name;
  ori_apb_manager            mgr;
  ori_tb_chain_sw            sw;
  int                        cfg_idx;
  int unsigned               n;
  bit                        updown;
  int unsigned               kind       [];
  bit                 [31:0] reset_base [ori_pkg::NumAddrRegions                       ];
  bit                 [31:0] reset_limit[ori_pkg::NumAddrRegions                       ];
  bit                 [31:0] reset_ctrl [ori_pkg::NumAddrRegions                       ];
  ori_tb_cfg_expect_t        exp;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               max_wait;

  int unsigned               cnt_non_si;
  bit                 [31:0] prev       [];  // GATED_CYCLES of every router, last pass

  localparam int unsigned KindMi = 1;  // kind[r]: 0 no endpoint, 1 MI, 2 SI
  // Region base and limit: page numbers of 32 - 12 = 20 bits on the shipped 32-bit addresses
  localparam bit [31:0] PageMask = 32'h000F_FFFF;
  localparam int unsigned KindSi = 2;

  function new(string name_val, ori_apb_manager mgr_val, int cfg_idx_val, int unsigned n_val,
               bit updown_val, ori_tb_cfg_expect_t exp_val);
    this.name    = name_val;
    this.mgr     = mgr_val;
    this.cfg_idx = cfg_idx_val;
    this.n       = n_val;
    this.updown  = updown_val;
    this.exp     = exp_val;
    sw           = new({name_val, ".sw"}, mgr_val);
    kind         = new[n_val];
    errors       = 0;
    checks       = 0;
    max_wait     = 0;
    cnt_non_si   = 0;
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      $error("%s: %s", name, msg);
      errors++;
    end
  endfunction

  task acc(input int unsigned node, input bit [11:0] addr, input bit write, input bit [31:0] wdata,
           input bit want_err, input bit check_rdata, input bit [31:0] want_rdata,
           output bit [31:0] rdata);
    bit           err;
    bit    [31:0] status;
    string        what;
    what = $sformatf("%s node %0d offset 0x%03h", write ? "write" : "read", node, addr);
    sw.access(node, addr, write, wdata, rdata, err, status);
    if (mgr.last_wait > max_wait) max_wait = mgr.last_wait;
    check(err == want_err, $sformatf("%s: PSLVERR %0b, expected %0b", what, err, want_err));
    // A stop or node err sets NODE_ERR.node_err, a node index with no stop .unanswered.
    check(status == (!want_err ? 32'h0 : (node < n) ? NodeErrNode : NodeErrUnanswered), $sformatf(
          "%s: NODE_ERR 0x%08h, expected err %0b", what, status, want_err));
    if (want_err && !write) check(rdata == 0, $sformatf("%s: failed read 0x%08h", what, rdata));
    if (check_rdata && !write) begin
      check(rdata == want_rdata, $sformatf(
            "%s: read 0x%08h, expected 0x%08h", what, rdata, want_rdata));
    end
  endtask

  task step_global();
    bit [31:0] data;
    sw.read_reg(RegId, data);
    check(data == IdValue, $sformatf("ID 0x%08h", data));
    sw.read_reg(RegVersion, data);
    check(data == VersionValue, $sformatf("VERSION 0x%08h", data));
    sw.read_reg(RegCfgTopo, data);
    check(
        data == {8'(exp.mesh_y), 8'(exp.mesh_x), 8'(exp.routers), 4'h0, 2'(exp.routing),
                   2'(exp.topo)},
        $sformatf("CFG_TOPO 0x%08h", data));
    sw.read_reg(RegCfgEp, data);
    check(data == {7'h0, exp.link_retry, 8'(exp.si), 8'(exp.mi), 8'(exp.ep)}, $sformatf(
          "CFG_EP 0x%08h", data));
    sw.read_reg(RegCtrl, data);
    check(data == CtrlReset, $sformatf("CTRL 0x%08h", data));
  endtask

  function bit is_si_router(int unsigned r);
    return r < n && kind[r] == KindSi;
  endfunction

  // A random router index that is not an SI (an MI or a router without an endpoint).
  function int unsigned rand_non_si();
    int unsigned r;
    do r = $urandom_range(n - 1); while (is_si_router(r));
    return r;
  endfunction

  function int unsigned rand_si();
    int unsigned r;
    do r = $urandom_range(n - 1); while (!is_si_router(r));
    return r;
  endfunction

  // Region registers at every MI against a shadow of each region. A write of +8 whose
  // destination is not an SI answers err and is not applied (AXI network interface
  // specification, "Address decode"); read-back values use SI destinations.
  task step_mi_regions();
    bit [31:0] rdata;
    bit [31:0] base;
    bit [31:0] limit;
    bit [31:0] ctrl;
    bit [31:0] sh_ctrl;
    bit [11:0] off;
    bit        bad;
    for (int unsigned r = 0; r < n; r++) begin
      if (kind[r] != KindMi) continue;
      for (int unsigned i = 0; i < ori_pkg::NumAddrRegions; i++) begin
        off = 12'(16 * i);
        acc(r, off + 0, 1'b0, 0, 1'b0, 1'b1, reset_base[i], rdata);
        acc(r, off + 4, 1'b0, 0, 1'b0, 1'b1, reset_limit[i], rdata);
        acc(r, off + 8, 1'b0, 0, 1'b0, 1'b1, reset_ctrl[i], rdata);
        base  = $urandom();
        limit = $urandom();
        ctrl  = {1'($urandom()), 26'h0, 5'(rand_si())};
        acc(r, off + 0, 1'b1, base, 1'b0, 1'b0, 0, rdata);
        acc(r, off + 4, 1'b1, limit, 1'b0, 1'b0, 0, rdata);
        // Base and limit are page numbers: the bits above the page width read 0 (AXI network
        // interface specification, "Address decode").
        base &= PageMask;
        limit &= PageMask;
        acc(r, off + 8, 1'b1, ctrl | (32'($urandom()) & 32'h7FFF_FFE0), 1'b0, 1'b0, 0, rdata);
        sh_ctrl = ctrl;
        // A destination that is not an SI (an MI or a router without an endpoint), with the
        // enable bit flipped: err, the region unchanged. The read-back below checks both
        // writes.
        acc(r, off + 8, 1'b1, {~ctrl[31], 26'h0, 5'(rand_non_si())}, 1'b1, 1'b0, 0, rdata);
        cnt_non_si++;
        acc(r, off + 0, 1'b0, 0, 1'b0, 1'b1, base, rdata);
        acc(r, off + 4, 1'b0, 0, 1'b0, 1'b1, limit, rdata);
        acc(r, off + 8, 1'b0, 0, 1'b0, 1'b1, sh_ctrl, rdata);
        // One region per MI: a destination beyond the router count, then the reset map back;
        // a reset region whose destination is not an SI (disabled at reset) cannot be written
        // back and keeps the value written above.
        if (i == r % ori_pkg::NumAddrRegions) begin
          if (n < 32) begin
            acc(r, off + 8, 1'b1, {~ctrl[31], 26'h0, 5'($urandom_range(31, n))}, 1'b1, 1'b0, 0,
                rdata);
            acc(r, off + 8, 1'b0, 0, 1'b0, 1'b1, sh_ctrl, rdata);
          end
          acc(r, off + 0, 1'b1, reset_base[i], 1'b0, 1'b0, 0, rdata);
          acc(r, off + 4, 1'b1, reset_limit[i], 1'b0, 1'b0, 0, rdata);
          bad = !is_si_router(int'(reset_ctrl[i][4:0]));
          acc(r, off + 8, 1'b1, reset_ctrl[i], bad, 1'b0, 0, rdata);
          if (!bad) sh_ctrl = reset_ctrl[i];
          acc(r, off + 8, 1'b0, 0, 1'b0, 1'b1, sh_ctrl, rdata);
          acc(r, off + 0, 1'b0, 0, 1'b0, 1'b1, reset_base[i], rdata);
        end
      end
    end
  endtask

  function bit [31:0] entry_read(bit [3:0] e, bit inject);
    bit p;
    p = (^e) ^ inject;
    return {26'h0, inject, p, e};
  endfunction

  task step_route_tables();
    bit [31:0] rdata;
    bit [11:0] off;
    int        e;
    bit [ 3:0] v;
    for (int unsigned r = 0; r < n; r++) begin
      if (!updown) begin
        acc(r, RouterBase, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
        acc(r, RouterBase + 12'h004, 1'b1, 32'h9, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'h7FC, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
        continue;
      end
      for (int unsigned dst = 0; dst < n; dst++) begin
        for (int unsigned ph = 0; ph < 2; ph++) begin
          off = RouterBase + 12'(4 * (2 * dst + ph));
          e   = ori_model_dpi_pkg::ori_model_table_entry(cfg_idx, r, dst, ph);
          check(e >= 0 && e < 16, $sformatf("model table entry %0d", e));
          acc(r, off, 1'b0, 0, 1'b0, 1'b1, entry_read(4'(e), 1'b0), rdata);
          v = 4'($urandom());
          acc(r, off, 1'b1, {23'h0, 1'b0, 4'h0, v}, 1'b0, 1'b0, 0, rdata);
          acc(r, off, 1'b0, 0, 1'b0, 1'b1, entry_read(v, 1'b0), rdata);
          acc(r, off, 1'b1, {23'h0, 1'b1, 4'h0, v}, 1'b0, 1'b0, 0, rdata);
          acc(r, off, 1'b0, 0, 1'b0, 1'b1, entry_read(v, 1'b1), rdata);
          acc(r, off, 1'b1, 32'(e), 1'b0, 1'b0, 0, rdata);
          acc(r, off, 1'b0, 0, 1'b0, 1'b1, entry_read(4'(e), 1'b0), rdata);
        end
      end
      // Entries of destinations beyond the router count, other router offsets
      acc(r, RouterBase + 12'(8 * n), 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, RouterBase + 12'(8 * n + 4), 1'b1, 32'h9, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'h7FC, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
    end
  endtask

  task step_errors();
    bit [31:0] rdata;
    for (int unsigned r = 0; r < n; r++) begin
      if (kind[r] != KindMi) begin
        acc(r, 12'h000, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'h008, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'h0F4, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      end
      if (exp.link_retry) begin
        // The link-layer log answers 0xC00 - 0xFFF: err at its unmapped offsets only.
        acc(r, 12'hC10, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'hC3C, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
      end else begin
        acc(r, 12'hC00, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'hC00, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
        acc(r, 12'(12'hC00 + 4 * $urandom_range(255)), 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      end
      acc(r, 12'hFFC, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
    end
    for (int unsigned node = n; node < 32; node += (32 - n) / 3 + 1) begin
      acc(node, RouterBase, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
    end
    acc(31, 12'h000, 1'b1, 32'h0, 1'b1, 1'b0, 0, rdata);
  endtask


  // ------------------------------------------------------------------------------------------
  // New global registers through the crossing
  // ------------------------------------------------------------------------------------------
  task step_global_new();
    bit [31:0] data;
    bit [31:0] v;
    sw.read_reg(RegSiTimeoutLimit, data);
    check(data == SiTimeoutLimitReset, $sformatf("SI_TIMEOUT_LIMIT after reset 0x%08h", data));
    sw.read_reg(RegCntCtrl, data);
    check(data == CntCtrlReset, $sformatf("CNT_CTRL after reset 0x%08h", data));
    sw.read_reg(RegQuiesceReq, data);
    check(data == 32'h0, $sformatf("QUIESCE_REQ after reset 0x%08h", data));
    sw.read_reg(RegQuiesceAck, data);
    check(data == 32'h0, $sformatf("QUIESCE_ACK after reset 0x%08h", data));
    for (int unsigned k = 0; k < 4; k++) begin
      v = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom();
      sw.write_reg(RegSiTimeoutLimit, v);
      sw.read_reg(RegSiTimeoutLimit, data);
      check(data == (v & TimeoutMask), $sformatf(
            "SI_TIMEOUT_LIMIT after 0x%08h reads 0x%08h", v, data));
    end
    sw.write_reg(RegSiTimeoutLimit, SiTimeoutLimitReset);
    // QUIESCE_ACK is read-only: a write is ignored.
    sw.write_reg(RegQuiesceAck, 32'hFFFF_FFFF);
    sw.read_reg(RegQuiesceAck, data);
    check(data == 32'h0, $sformatf("QUIESCE_ACK after a write of ones 0x%08h", data));
  endtask

  // ------------------------------------------------------------------------------------------
  // Counter node of every router position
  // ------------------------------------------------------------------------------------------
  function bit has_ep(int unsigned r);
    return kind[r] != 0;
  endfunction

  // Endpoint index of router r: its rank among the routers with an endpoint.
  function int unsigned ep_of(int unsigned r);
    int unsigned e;
    e = 0;
    for (int unsigned i = 0; i < r; i++) if (has_ep(i)) e++;
    return e;
  endfunction

  task read_gated(int unsigned r, output bit [31:0] v);
    acc(r, CntGated, 1'b0, 0, 1'b0, 1'b0, 0, v);
  endtask

  task step_cnt_map();
    bit          [31:0] rdata;
    bit          [11:0] off;
    int unsigned        knd;
    for (int unsigned r = 0; r < n; r++) begin
      // Every word of the table; with the AXI ports idle no flit moves, no MI completes and
      // no NI is quiesced or fenced: every register reads 0 except GATED_CYCLES.
      for (off = CntBase; off < 12'h8B0; off += 4) begin
        knd = cnt_word_kind(off);
        if (knd == CntWordNone) begin
          acc(r, off, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
          acc(r, off, 1'b1, $urandom(), 1'b1, 1'b0, 0, rdata);
        end else if (off == CntGated) begin
          acc(r, off, 1'b0, 0, 1'b0, 1'b0, 0, rdata);
          check(rdata != 0, $sformatf("router %0d: GATED_CYCLES 0 on an idle router", r));
        end else begin
          acc(r, off, 1'b0, 0, 1'b0, 1'b1, 32'h0, rdata);
        end
      end
      // Writes of read-only registers: err (and no effect: read 0 again)
      acc(r, CntPortFlits + 12'(16 * $urandom_range(4)), 1'b1, 32'hFFFF_FFFF, 1'b1, 1'b0, 0, rdata);
      acc(r, CntPortNone, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
      acc(r, CntNiStatus, 1'b1, 32'h7, 1'b1, 1'b0, 0, rdata);
      acc(r, CntNiStatus, 1'b0, 0, 1'b0, 1'b1, 32'h0, rdata);
      acc(r, CntMiRdCount, 1'b1, 32'h5, 1'b1, 1'b0, 0, rdata);
      acc(r, CntMiRdCount, 1'b0, 0, 1'b0, 1'b1, 32'h0, rdata);
      acc(r, CntGated, 1'b1, 32'h0, 1'b1, 1'b0, 0, rdata);
      // NI_CTRL: a write is accepted everywhere (no SI: no effect)
      acc(r, CntNiCtrl, 1'b1, 32'h1, 1'b0, 1'b0, 0, rdata);
      acc(r, CntNiCtrl, 1'b1, 32'h0, 1'b0, 1'b0, 0, rdata);
      acc(r, CntNiStatus, 1'b0, 0, 1'b0, 1'b1, 32'h0, rdata);
      // paddr[1:0] select nothing (register specification, "Node register window"): a
      // transfer at +1 .. +3 reaches the aligned register. Then unmapped words up to 0xBFF.
      acc(r, CntPortBusy + 12'h1, 1'b0, 0, 1'b0, 1'b1, 32'h0, rdata);
      acc(r, CntGated + 12'h2, 1'b0, 0, 1'b0, 1'b0, 0, rdata);
      acc(r, CntNiCtrl + 12'h3, 1'b1, 32'h0, 1'b0, 1'b0, 0, rdata);
      acc(r, 12'h8FC, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'h900, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'(12'h8B0 + 4 * $urandom_range(211)), 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'hBFC, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'hBFC, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
    end
  endtask

  // One pass over every router's GATED_CYCLES against the previous pass (prev); cmp: 0 equal,
  // 1 above, 2 zero.
  task gated_pass(string what, int unsigned cmp);
    bit [31:0] v;
    for (int unsigned r = 0; r < n; r++) begin
      read_gated(r, v);
      unique case (cmp)
        0:
        check(v == prev[r], $sformatf(
              "%s: router %0d GATED_CYCLES %0d, before %0d", what, r, v, prev[r]));
        1:
        check(v > prev[r], $sformatf(
              "%s: router %0d GATED_CYCLES %0d, not above %0d", what, r, v, prev[r]));
        default: check(v == 0, $sformatf("%s: router %0d GATED_CYCLES %0d", what, r, v));
      endcase
      prev[r] = v;
    end
  endtask

  // CNT_CTRL end to end on GATED_CYCLES, which counts at every idle router while its clock is
  // gated (CTRL.clkgate_en 1, the reset value).
  task step_cnt_ctrl();
    bit [31:0] data;
    prev = new[n];
    for (int unsigned r = 0; r < n; r++) prev[r] = 0;
    gated_pass("counting", 1);
    gated_pass("counting, second pass", 1);
    // Freeze: every counter held
    sw.write_reg(RegCntCtrl, 32'h3);
    sw.read_reg(RegCntCtrl, data);
    check(data == 32'h3, $sformatf("CNT_CTRL after a write of 0x3 reads 0x%08h", data));
    gated_pass("frozen", 1);  // the last counts before the freeze
    gated_pass("frozen, second pass", 0);
    // Clear while frozen: every counter 0, and stays 0; clear reads 0
    sw.write_reg(RegCntCtrl, 32'h7);
    sw.read_reg(RegCntCtrl, data);
    check(data == 32'h3, $sformatf("CNT_CTRL after a write of 0x7 reads 0x%08h", data));
    gated_pass("cleared while frozen", 2);
    gated_pass("cleared while frozen, second pass", 2);
    // Unfreeze: counting again
    sw.write_reg(RegCntCtrl, 32'h1);
    gated_pass("unfrozen", 1);
    // Enable low: held
    sw.write_reg(RegCntCtrl, 32'h0);
    sw.read_reg(RegCntCtrl, data);
    check(data == 32'h0, $sformatf("CNT_CTRL after a write of 0x0 reads 0x%08h", data));
    gated_pass("disabled", 1);
    gated_pass("disabled, second pass", 0);
    sw.write_reg(RegCntCtrl, 32'h1);
    gated_pass("enabled again", 1);
    // CTRL.clkgate_en low: every gate on, no gated cycle to count
    sw.write_reg(RegCtrl, CtrlReset & ~(32'h1 << CtrlClkgateEn));
    gated_pass("clock gates off", 1);
    gated_pass("clock gates off, second pass", 0);
    sw.write_reg(RegCtrl, CtrlReset);
    gated_pass("clock gates on again", 1);
    // Clear while counting: every counter restarts from 0, below its value before the clear
    gated_pass("before a clear", 1);
    sw.write_reg(RegCntCtrl, 32'h5);
    sw.read_reg(RegCntCtrl, data);
    check(data == CntCtrlReset, $sformatf("CNT_CTRL after a write of 0x5 reads 0x%08h", data));
    for (int unsigned r = 0; r < n; r++) begin
      bit [31:0] v;
      read_gated(r, v);
      check(
          v < prev[r], $sformatf(
          "cleared while counting: router %0d GATED_CYCLES %0d, %0d before the clear", r, v, prev[r]
          ));
    end
  endtask

  // Waits for QUIESCE_ACK to read want (at most max_polls reads).
  task wait_qack(bit [31:0] want, string what);
    bit          [31:0] data;
    int unsigned        polls;
    polls = 0;
    do begin
      sw.read_reg(RegQuiesceAck, data);
      polls++;
    end while (data != want && polls < 64);
    check(data == want, $sformatf(
          "%s: QUIESCE_ACK 0x%08h after %0d reads, expected 0x%08h", what, data, polls, want));
  endtask

  task check_ni_status(bit [31:0] req, string what);
    bit [31:0] rdata;
    bit [31:0] want;
    for (int unsigned r = 0; r < n; r++) begin
      want = (has_ep(r) && req[ep_of(r)]) ? 32'h3 : 32'h0;
      acc(r, CntNiStatus, 1'b0, 0, 1'b0, 1'b1, want, rdata);
    end
  endtask

  task step_quiesce();
    bit [31:0] data;
    bit [31:0] ep_mask;
    ep_mask = 32'((64'd1 << exp.ep) - 64'd1);
    // One endpoint at a time, the AXI ports idle: the NI drains at once.
    for (int unsigned r = 0; r < n; r++) begin
      if (!has_ep(r)) continue;
      sw.write_reg(RegQuiesceReq, 32'h1 << ep_of(r));
      sw.read_reg(RegQuiesceReq, data);
      check(data == 32'h1 << ep_of(r), $sformatf("QUIESCE_REQ reads 0x%08h", data));
      wait_qack(32'h1 << ep_of(r), $sformatf("quiesce of endpoint %0d (router %0d)", ep_of(r), r));
      check_ni_status(32'h1 << ep_of(r), $sformatf("quiesce of endpoint %0d", ep_of(r)));
      sw.write_reg(RegQuiesceReq, 32'h0);
      wait_qack(32'h0, $sformatf("end of the quiesce of endpoint %0d", ep_of(r)));
    end
    check_ni_status(32'h0, "after every quiesce");
    // Every bit: the bits from CFG_EP.endpoints up are stored and read back, their ack is 0.
    sw.write_reg(RegQuiesceReq, 32'hFFFF_FFFF);
    sw.read_reg(RegQuiesceReq, data);
    check(data == 32'hFFFF_FFFF, $sformatf("QUIESCE_REQ after a write of ones 0x%08h", data));
    wait_qack(ep_mask, "quiesce of every endpoint");
    check_ni_status(ep_mask, "quiesce of every endpoint");
    sw.write_reg(RegQuiesceReq, 32'h0);
    wait_qack(32'h0, "end of the quiesce of every endpoint");
    check_ni_status(32'h0, "after the quiesce of every endpoint");
    // No request was answered while quiesced: NI_FENCED_CNT stays 0.
    for (int unsigned r = 0; r < n; r++) begin
      acc(r, CntNiFencedCnt, 1'b0, 0, 1'b0, 1'b1, 32'h0, data);
    end
  endtask

  // The node register window through the APB crossing (register specification, "Node register
  // window"): back-to-back transfers (no idle cycles) at every router position to every node
  // kind: MI region registers (written and read back in the next transfer), the error-log
  // node's ERR_STATUS (0 on the idle fabric) and a counter, the route table (up-down fabrics:
  // an entry written and read back; dimension order: err), the counter node's NI_STATUS, the
  // link-log range (err: from the stop without the link layer, from the link-layer log at its
  // unmapped offsets with it), a counter-node
  // offset that is no register (err) and node indices with no stop (err, unanswered). Each
  // transfer's PREADY-low cycles (clk_cfg) are measured against those of a global register
  // (ID) read in the same run: the window adds the chain access, whose busy count the
  // specification gives ("Latency": N + 3 for a router, counter or error-log register, N + 3
  // or N + 4 for an MI region, N + 1 for an err of the stop or an unanswered request; plus
  // one cycle to PREADY) in NoC cycles, 5 to a clk_cfg cycle; the added cycles must lie within
  // that count divided by 5, rounded down, and the same rounded up plus two (the crossing's
  // synchronizer phase). Failed transfers answer PSLVERR with their NODE_ERR flag
  // (ori_tb_chain_sw). The PREADY-low counts per node kind are printed as RESULT lines.
  int unsigned win_min[string];
  int unsigned win_max[string];
  int unsigned glob_min;
  int unsigned glob_max;

  task win_acc(string kind, int unsigned node, bit [11:0] addr, bit write, bit [31:0] wdata,
               bit want_err, bit check_rdata, bit [31:0] want_rdata, int unsigned busy_lo,
               int unsigned busy_hi);
    bit          [31:0] rdata;
    int unsigned        w;
    int unsigned        lo;
    int unsigned        hi;
    acc(node, addr, write, wdata, want_err, check_rdata, want_rdata, rdata);
    w  = sw.wait_cycles;
    lo = glob_min + (busy_lo + 1) / 5;
    hi = glob_max + (busy_hi + 1 + 4) / 5 + 2;
    check(w >= lo && w <= hi, $sformatf(
          "%s at router %0d offset 0x%03h: %0d PREADY-low cycles, expected %0d to %0d",
          kind,
          node,
          addr,
          w,
          lo,
          hi
          ));
    if (!win_min.exists(kind) || w < win_min[kind]) win_min[kind] = w;
    if (!win_max.exists(kind) || w > win_max[kind]) win_max[kind] = w;
  endtask

  task step_window();
    string        fab;
    bit    [31:0] data;
    bit    [31:0] v;
    bit    [11:0] off;
    mgr.idle_min = 0;
    mgr.idle_max = 0;
    glob_min     = 1000;
    glob_max     = 0;
    for (int unsigned i = 0; i < 16; i++) begin
      sw.read_reg(RegId, data);
      if (mgr.last_wait < glob_min) glob_min = mgr.last_wait;
      if (mgr.last_wait > glob_max) glob_max = mgr.last_wait;
    end
    check(data == IdValue, $sformatf("ID 0x%08h", data));
    for (int unsigned r = 0; r < n; r++) begin
      if (kind[r] == KindMi) begin
        off = 12'(16 * $urandom_range(ori_pkg::NumAddrRegions - 1)) + 12'h4;
        v   = $urandom() & PageMask;
        acc(r, off, 1'b0, 0, 1'b0, 1'b0, 0, data);
        win_acc("mi_region", r, off, 1'b1, v, 1'b0, 1'b0, 0, n + 3, n + 4);
        win_acc("mi_region", r, off, 1'b0, 0, 1'b0, 1'b1, v, n + 3, n + 4);
        win_acc("mi_region", r, off, 1'b1, data, 1'b0, 1'b0, 0, n + 3, n + 4);
      end else begin
        win_acc("stop_err", r, 12'h004, 1'b0, 0, 1'b1, 1'b0, 0, n + 3, n + 4);
      end
      win_acc("err_log", r, 12'h200, 1'b0, 0, 1'b0, 1'b1, 32'h0, n + 3, n + 3);
      win_acc("err_log", r, 12'h220, 1'b0, 0, 1'b0, 1'b1, 32'h0, n + 3, n + 3);
      if (updown) begin
        off = RouterBase + 12'(4 * $urandom_range(2 * n - 1));
        acc(r, off, 1'b0, 0, 1'b0, 1'b0, 0, v);
        win_acc("router", r, off, 1'b1, v & 32'hF, 1'b0, 1'b0, 0, n + 3, n + 3);
        win_acc("router", r, off, 1'b0, 0, 1'b0, 1'b1, entry_read(v[3:0], 1'b0), n + 3, n + 3);
      end else begin
        win_acc("router_err", r, RouterBase, 1'b0, 0, 1'b1, 1'b0, 0, n + 3, n + 3);
      end
      win_acc("cnt", r, CntNiStatus, 1'b0, 0, 1'b0, 1'b1, 32'h0, n + 3, n + 3);
      win_acc("cnt_err", r, 12'h854, 1'b0, 0, 1'b1, 1'b0, 0, n + 3, n + 3);
      if (exp.link_retry) begin
        // Unmapped offsets of the link-layer log: err from the node, not the stop.
        win_acc("link_err", r, 12'hC10, 1'b0, 0, 1'b1, 1'b0, 0, n + 3, n + 3);
        win_acc("link_err", r, 12'hFFC, 1'b1, $urandom(), 1'b1, 1'b0, 0, n + 3, n + 3);
      end else begin
        win_acc("stop_err", r, 12'hC00, 1'b0, 0, 1'b1, 1'b0, 0, n + 1, n + 1);
        win_acc("stop_err", r, 12'hFFC, 1'b1, $urandom(), 1'b1, 1'b0, 0, n + 1, n + 1);
      end
    end
    for (int unsigned k = n; k < 32; k += 5) begin
      win_acc("unanswered", k, RouterBase, 1'b0, 0, 1'b1, 1'b0, 0, n + 1, n + 1);
    end
    fab = updown ? "hub" : "edge";
    $display("RESULT window_wait_global_%s %0d to %0d cfg cycles", fab, glob_min, glob_max);
    foreach (win_min[k]) begin
      $display("RESULT window_wait_%s_%s %0d to %0d cfg cycles", k, fab, win_min[k], win_max[k]);
    end
    mgr.idle_max = 1;
  endtask

  task run();
    string steps;
    mgr.idle_min = 0;
    mgr.idle_max = 1;
    if ($value$plusargs("top_steps=%s", steps)) begin
      if (steps == "window") step_window();
      else check(1'b0, $sformatf("unknown +top_steps=%s", steps));
      errors += sw.errors;
      $display("%s: steps %s, %0d window transfers, %0d checks", name, steps, sw.num_access,
               checks);
      return;
    end
    step_global();
    step_mi_regions();
    step_route_tables();
    step_errors();
    step_global_new();
    step_cnt_map();
    step_cnt_ctrl();
    step_quiesce();
    errors += sw.errors;
    $display("%s: %0d chain accesses, %0d checks, %0d APB transfers, up to %0d wait states", name,
             sw.num_access, checks, mgr.num_reads + mgr.num_writes, max_wait);
    $display("%s: %0d region writes with a destination that is not an SI", name, cnt_non_si);
  endtask

endclass
