// ori_mi_region_test: the MI's node registers (AXI network interface specification, "Address
// decode"): region i at 16 * i, +0 base, +4 limit, +8 {enable[31], dest[4:0]}. For a region of
// the reset map, writes of its destination word naming each router that is not an SI, and a
// number beyond the routers, answer err and leave the word as it was; a write naming an SI
// answers without err and reads back. The reset map is restored at the end and a short
// traffic run checks that the decode still follows the model's reset map. Not checked here:
// base and limit writes (used by the driver tests through the register block).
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
    access (1'b0, 16 * region + 8, '0, rd, err);
    if (rd != orig)
      fail($sformatf("destination word %0h after restore, reset value %0h", rd, orig));
    // The decode still follows the reset map.
    for (int i = 0; i < 60; i++) env.mgr.send(make($urandom_range(1), ($urandom_range(4) == 0)));
    drain("traffic after the register writes");
    final_checks();
  endtask

endclass
