// ori_mi_region_test: the MI's node registers (AXI network interface specification, "Address
// decode"): region i at 16 * i, +0 base, +4 limit, +8 {enable[31], dest[4:0]}. For a region of
// the reset map, writes of its destination word naming each router that is not an SI, and a
// number beyond the routers, answer err and leave the word as it was; a write naming an SI
// answers without err and reads back. The reset map is restored at the end and a short
// traffic run checks that the decode still follows the model's reset map. Base and limit of
// that region: a write with every bit set reads back the PageW page bits only (the bits above
// read 0), then the reset values are restored and read back. Unmapped words answer err
// (registers specification, "Node register window": an unmapped or misaligned offset): word 3
// of a region (a read returns zero, a write changes no register), a misaligned offset and the
// first offset above the 16 regions.
class ori_mi_region_test extends ori_mi_base_test;

  localparam int unsigned AckCycles = 32;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  // One access on the node register port: req for one cycle, then wait for ack.
  task access (bit write, int unsigned addr, bit [31:0] wdata, output bit [31:0] rdata,
               output bit err);
    int unsigned n;
    @(posedge ctl.clk_i);
    ctl.node_req.req   <= 1'b1;
    ctl.node_req.write <= write;
    ctl.node_req.addr  <= ori_pkg::NodeAddrW'(addr);
    ctl.node_req.wdata <= wdata;
    @(posedge ctl.clk_i);
    ctl.node_req.req <= 1'b0;
    n = 0;
    while (ctl.node_rsp.ack !== 1'b1 && n < AckCycles) begin
      @(posedge ctl.clk_i);
      n++;
    end
    // Read at the edge that ends the ack cycle (values of that cycle).
    rdata = ctl.node_rsp.rdata;
    err   = ctl.node_rsp.err;
    if (ctl.node_rsp.ack !== 1'b1) begin
      fail(
          $sformatf(
          "node register %s at %0h: no ack in %0d cycles", write ? "write" : "read", addr, AckCycles
          ));
      err = 1'b1;
    end
  endtask

  // Base (+0) and limit (+4): PageW bits, the bits above read 0.
  task base_limit(int region);
    bit          [31:0] orig;
    bit          [31:0] rd;
    bit                 err;
    bit          [31:0] mask;
    int unsigned        page_w;
    bit          [31:0] pats   [3];
    // Write patterns: every bit, alternating bits, none.
    pats   = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0000_0000};
    page_w = env.cfg.axi_addr_w - ori_pkg::RegionPageOffW;
    mask   = (page_w >= 32) ? '1 : ((32'd1 << page_w) - 1);
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned addr;
      addr = 16 * region + 4 * k;
      access (1'b0, addr, '0, orig, err);
      if (err) fail($sformatf("%s word read answered err", k ? "limit" : "base"));
      if ((orig & ~mask) != 0) begin
        fail($sformatf("%s word %0h has bits above the page number", k ? "limit" : "base", orig));
      end
      foreach (pats[i]) begin
        access (1'b1, addr, pats[i], rd, err);
        if (err) fail($sformatf("%s write %0h answered err", k ? "limit" : "base", pats[i]));
        access (1'b0, addr, '0, rd, err);
        if (err || rd != (pats[i] & mask)) begin
          fail($sformatf(
               "%s write %0h read back %0h (err %0b), expected %0h",
               k ? "limit" : "base",
               pats[i],
               rd,
               err,
               pats[i] & mask
               ));
        end
      end
      access (1'b1, addr, orig, rd, err);
      access (1'b0, addr, '0, rd, err);
      if (err || rd != orig) begin
        fail($sformatf("%s word %0h after restore, reset value %0h", k ? "limit" : "base", rd, orig
             ));
      end
    end
    $display("region %0d: base and limit written with %0d patterns each and restored", region,
             $size(pats));
  endtask

  // Unmapped words: err; a read returns zero and a write changes no region register.
  task unmapped(int region);
    bit          [31:0] orig_w[3];
    bit          [31:0] rd;
    bit                 err;
    int unsigned        bad   [3];
    bad[0] = 16 * region + 12;  // word 3 of the region
    bad[1] = 16 * region + 1;  // misaligned
    bad[2] = 16 * ori_pkg::NumAddrRegions;  // above the regions
    for (int unsigned w = 0; w < 3; w++) access (1'b0, 16 * region + 4 * w, '0, orig_w[w], err);
    foreach (bad[i]) begin
      access (1'b0, bad[i], '0, rd, err);
      if (!err || rd != 0) begin
        fail($sformatf("unmapped read at %0h: err %0b data %0h, expected err and 0", bad[i], err, rd
             ));
      end
      access (1'b1, bad[i], 32'hFFFF_FFFF, rd, err);
      if (!err) fail($sformatf("unmapped write at %0h answered without err", bad[i]));
      for (int unsigned w = 0; w < 3; w++) begin
        access (1'b0, 16 * region + 4 * w, '0, rd, err);
        if (rd != orig_w[w]) begin
          fail($sformatf(
               "unmapped write at %0h changed word %0d of region %0d to %0h from %0h",
               bad[i],
               w,
               region,
               rd,
               orig_w[w]
               ));
        end
      end
    end
    $display("region %0d: %0d unmapped offsets answered err", region, $size(bad));
  endtask

  virtual task run();
    bit          [31:0] orig;
    bit          [31:0] rd;
    bit          [31:0] w;
    bit                 err;
    int                 region;
    int unsigned        nr;
    int unsigned        n_err;
    int unsigned        n_ok;
    reset();
    env.set_pressure(100);
    nr     = ori_pkg::num_routers(env.cfg);
    region = -1;
    for (int i = 0; i < ori_pkg::NumAddrRegions && region < 0; i++) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 3) == 1) region = i;
    end
    if (region < 0) begin
      fail("no enabled region in the reset map");
      return;
    end
    access (1'b0, 16 * region + 8, '0, orig, err);
    if (err) fail("destination word read answered err");
    n_err = 0;
    n_ok  = 0;
    for (int unsigned d = 0; d <= nr && d < 32; d++) begin
      w = 32'h8000_0000 | 32'(d);
      access (1'b1, 16 * region + 8, w, rd, err);
      if (d < nr && ori_pkg::is_si(env.cfg.ep[d])) begin
        n_ok++;
        if (err) fail($sformatf("destination %0d (an SI): write answered err", d));
        access (1'b0, 16 * region + 8, '0, rd, err);
        if (rd != w) fail($sformatf("destination %0d (an SI): read back %0h", d, rd));
        access (1'b1, 16 * region + 8, orig, rd, err);
      end else begin
        n_err++;
        if (!err) fail($sformatf("destination %0d (not an SI): write answered without err", d));
        access (1'b0, 16 * region + 8, '0, rd, err);
        if (rd != orig) begin
          fail($sformatf("destination %0d (not an SI): word changed to %0h from %0h", d, rd, orig));
        end
      end
    end
    $display("region %0d: %0d destinations refused with err, %0d SI destinations taken", region,
             n_err, n_ok);
    base_limit(region);
    unmapped(region);
    access (1'b0, 16 * region + 8, '0, rd, err);
    if (rd != orig)
      fail($sformatf("destination word %0h after restore, reset value %0h", rd, orig));
    // The decode still follows the reset map.
    for (int i = 0; i < 60; i++) env.mgr.send(make($urandom_range(1), ($urandom_range(4) == 0)));
    drain("traffic after the register writes");
    final_checks();
  endtask

endclass
