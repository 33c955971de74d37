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
//   NI offsets at SI routers and routers without an endpoint, offsets from 0x800 up, and
//     node indices with no stop (the request returns unanswered) answered err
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
  bit                 [31:0] reset_base [ori_pkg::NumAddrRegions];
  bit                 [31:0] reset_limit[ori_pkg::NumAddrRegions];
  bit                 [31:0] reset_ctrl [ori_pkg::NumAddrRegions];
  ori_tb_cfg_expect_t        exp;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               max_wait;

  int unsigned               cnt_non_si;

  localparam int unsigned KindMi = 1;  // kind[r]: 0 no endpoint, 1 MI, 2 SI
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
    check(status == (32'h2 | (32'(want_err) << StatusErr)), $sformatf(
          "%s: CHAIN_STATUS 0x%08h, expected err %0b", what, status, want_err));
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
    check(data == {8'h0, 8'(exp.si), 8'(exp.mi), 8'(exp.ep)}, $sformatf("CFG_EP 0x%08h", data));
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
      acc(r, 12'h800, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
      acc(r, 12'hFFC, 1'b1, 32'h1, 1'b1, 1'b0, 0, rdata);
    end
    for (int unsigned node = n; node < 32; node += (32 - n) / 3 + 1) begin
      acc(node, RouterBase, 1'b0, 0, 1'b1, 1'b0, 0, rdata);
    end
    acc(31, 12'h000, 1'b1, 32'h0, 1'b1, 1'b0, 0, rdata);
  endtask

  task run();
    mgr.idle_min = 0;
    mgr.idle_max = 1;
    step_global();
    step_mi_regions();
    step_route_tables();
    step_errors();
    errors += sw.errors;
    $display("%s: %0d chain accesses, %0d checks, %0d APB transfers, up to %0d wait states", name,
             sw.num_access, checks, mgr.num_reads + mgr.num_writes, max_wait);
    $display("%s: %0d region writes with a destination that is not an SI", name, cnt_non_si);
  endtask

endclass
