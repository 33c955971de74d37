// ori_mi_page_test: the address decode at 4 KiB granularity (AXI network interface
// specification, "Address decode": base and limit are page numbers, limit inclusive, only the
// start address of a burst is decoded). A region that the reset map leaves disabled is
// programmed through the node registers with a three-page range in the unmapped space, and a
// second one with a single page; the model's map gets the same regions. Node registers: base
// and limit read back as written within the page width, the bits above read 0. Bursts, each
// written and read, checked by the scoreboard against the model: a 16-beat INCR at the first
// byte of the first page; a single beat at the byte before the base (DECERR); a 16-beat INCR
// that starts in the last page and ends on its last byte, a 16-beat WRAP and a 16-beat FIXED
// in the last page, a single beat at the last byte of the limit page (all in the region); a
// 16-beat INCR and a single beat at the first byte of the page after the limit (DECERR); an
// INCR that starts in the last page and would cross into the next one (SLVERR, illegal); the
// first and last byte of the single-page region, and the page after it (DECERR). AXI4-Lite:
// single full-width beats at the same places. The reset map is restored at the end.
class ori_mi_page_test extends ori_mi_region_test;

  localparam int unsigned PageBytes = 4096;

  int unsigned page_w;
  int          n_sent;

  function new(ori_mi_env env, virtual ori_ni_ctl_if ctl);
    super.new(env, ctl);
  endfunction

  // Writes one region through the node registers and checks the read-back; the model's map
  // gets the same region in byte addresses.
  task program_region(int region, bit [31:0] base_page, bit [31:0] limit_page, int dest);
    bit [31:0] rd;
    bit [31:0] mask;
    bit        err;
    mask = (32'h1 << page_w) - 1;
    // Disabled first (with an SI destination: a write naming another router is refused). Bits
    // above the page width are written ones: they must read 0.
    access (1'b1, 16 * region + 8, 32'(dest), rd, err);
    if (err) fail($sformatf("region %0d: disable answered err", region));
    access (1'b1, 16 * region + 0, base_page | ~mask, rd, err);
    if (err) fail($sformatf("region %0d: base write answered err", region));
    access (1'b1, 16 * region + 4, limit_page | ~mask, rd, err);
    if (err) fail($sformatf("region %0d: limit write answered err", region));
    access (1'b1, 16 * region + 8, 32'h8000_0000 | 32'(dest), rd, err);
    if (err) fail($sformatf("region %0d: enable with destination %0d answered err", region, dest));
    access (1'b0, 16 * region + 0, '0, rd, err);
    if (err || rd != base_page) begin
      fail($sformatf(
           "region %0d: base reads 0x%08h (err %0b), page 0x%05h", region, rd, err, base_page));
    end
    access (1'b0, 16 * region + 4, '0, rd, err);
    if (err || rd != limit_page) begin
      fail($sformatf(
           "region %0d: limit reads 0x%08h (err %0b), page 0x%05h", region, rd, err, limit_page));
    end
    access (1'b0, 16 * region + 8, '0, rd, err);
    if (err || rd != (32'h8000_0000 | 32'(dest))) begin
      fail($sformatf("region %0d: control reads 0x%08h (err %0b)", region, rd, err));
    end
    void'(ori_model_axi_dpi_pkg::ori_model_axi_set_region(
        env.cfg_idx,
        region,
        longint'(64'(base_page) * PageBytes),
        longint'(64'(limit_page) * PageBytes + PageBytes - 1),
        dest,
        1
    ));
  endtask

  // One write and one read of the same shape; the scoreboard takes the expected outcome from
  // the model. want: the outcome the specification gives, checked against the model first.
  function void pair(string what, bit [63:0] addr, int len, int size, int burst, int want);
    ori_axi_item it;
    int          got;
    int          lite_len;
    int          lite_size;
    lite_len  = env.lite ? 0 : len;
    lite_size = env.lite ? $clog2(env.cfg.axi_data_w / 8) : size;
    if (env.lite) addr &= ~64'(env.cfg.axi_data_w / 8 - 1);
    got = ori_model_axi_dpi_pkg::ori_model_axi_expect(
        env.cfg_idx, longint'(addr), lite_len, lite_size, env.lite ? 1 : burst, int'(env.lite));
    if (got != want) begin
      fail($sformatf(
           "%s at 0x%08h: the model gives %0d, the specification %0d", what, addr, got, want));
    end
    it          = new();
    it.is_write = 1'b1;
    it.id       = MaxIdW'(env.lite ? 0 : n_sent % 4);
    it.addr     = addr;
    it.len      = 8'(lite_len);
    it.size     = 3'(lite_size);
    it.burst    = 2'(env.lite ? ori_pkg::AxiBurstIncr : burst);
    it.cache    = 4'($urandom());
    it.prot     = 3'($urandom());
    it.qos      = 4'($urandom());
    it.user     = '0;
    env.mgr.fill_beats(it, 1'b0);
    env.mgr.send(it);
    it          = new();
    it.is_write = 1'b0;
    it.id       = MaxIdW'(env.lite ? 0 : n_sent % 4);
    it.addr     = addr;
    it.len      = 8'(lite_len);
    it.size     = 3'(lite_size);
    it.burst    = 2'(env.lite ? ori_pkg::AxiBurstIncr : burst);
    it.user     = '0;
    env.mgr.send(it);
    n_sent += 2;
  endfunction

  virtual task run();
    int                 region_a;
    int                 region_b;
    int                 dest;
    int unsigned        beat;
    int unsigned        max_size;
    bit          [31:0] p;
    bit          [31:0] q;
    bit          [31:0] o;
    bit          [63:0] last_page;
    reset();
    env.set_pressure(100);
    page_w   = env.cfg.axi_addr_w - 12;
    max_size = $clog2(env.cfg.axi_data_w / 8);
    beat     = env.cfg.axi_data_w / 8;
    n_sent   = 0;
    // Two regions the reset map leaves disabled, a destination of the reset map.
    region_a = -1;
    region_b = -1;
    for (int i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 3) != 0) continue;
      if (region_a < 0) region_a = i;
      else if (region_b < 0) region_b = i;
    end
    if (region_b < 0) begin
      fail("fewer than two disabled regions in the reset map");
      return;
    end
    dest = int'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, 0, 2));
    // Pages in the unmapped space: the first page above the last enabled reset region, plus
    // an odd offset, so that base and limit are not aligned to any larger block.
    p    = 32'h0;
    for (int i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      if (ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 3) == 0) continue;
      if (32'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 5)) >= p)
        p = 32'(ori_model_axi_dpi_pkg::ori_model_axi_region(env.cfg_idx, i, 5)) + 1;
    end
    p = p + 32'h123;
    q = p + 2;
    o = q + 32'h10;  // the single-page region
    if (ori_model_axi_dpi_pkg::ori_model_axi_match(
            env.cfg_idx, longint'(64'(p) * PageBytes - 1)
        ) != -2 || ori_model_axi_dpi_pkg::ori_model_axi_match(
            env.cfg_idx, longint'(64'(o + 1) * PageBytes)
        ) != -2) begin
      fail("the chosen pages are not unmapped in the reset map");
      return;
    end
    program_region(region_a, p, q, dest);
    program_region(region_b, o, o, dest);
    $display("pages: region %0d pages 0x%05h - 0x%05h, region %0d page 0x%05h, to router %0d",
             region_a, p, q, region_b, o, dest);
    last_page = 64'(q) * PageBytes;
    pair("16-beat INCR at the first byte of the first page", 64'(p) * PageBytes, 15, max_size,
         ori_pkg::AxiBurstIncr, dest);
    pair("single beat at the byte before the base", 64'(p) * PageBytes - 1, 0, 0,
         ori_pkg::AxiBurstIncr, ori_model_axi_dpi_pkg::ExpectDecerr);
    pair("16-beat INCR ending on the last byte of the last page", last_page + PageBytes - 16 * beat,
         15, max_size, ori_pkg::AxiBurstIncr, dest);
    pair("16-beat WRAP in the last page", last_page + PageBytes - 3 * beat, 15, max_size,
         ori_pkg::AxiBurstWrap, dest);
    pair("16-beat FIXED at the last byte of the last page", last_page + PageBytes - 1, 15, 0,
         ori_pkg::AxiBurstFixed, dest);
    pair("single beat at the last byte of the last page", last_page + PageBytes - 1, 0, 0,
         ori_pkg::AxiBurstIncr, dest);
    pair("16-beat INCR at the first byte of the page after the limit", last_page + PageBytes, 15,
         max_size, ori_pkg::AxiBurstIncr, ori_model_axi_dpi_pkg::ExpectDecerr);
    pair("single beat at the first byte after the limit", last_page + PageBytes, 0, 0,
         ori_pkg::AxiBurstIncr, ori_model_axi_dpi_pkg::ExpectDecerr);
    if (!env.lite) begin
      pair("INCR from the last page across its end", last_page + PageBytes - 8 * beat, 15, max_size,
           ori_pkg::AxiBurstIncr, ori_model_axi_dpi_pkg::ExpectSlverr);
    end
    pair("single-page region, first byte", 64'(o) * PageBytes, 0, max_size, ori_pkg::AxiBurstIncr,
         dest);
    pair("single-page region, 16 beats ending on its last byte",
         64'(o) * PageBytes + PageBytes - 16 * beat, 15, max_size, ori_pkg::AxiBurstIncr, dest);
    pair("single-page region, the next page", 64'(o + 1) * PageBytes, 3, max_size,
         ori_pkg::AxiBurstIncr, ori_model_axi_dpi_pkg::ExpectDecerr);
    drain("page edges");
    $display("pages: %0d transactions sent", n_sent);
    // Both regions disabled again (a destination other than an SI would be refused, so the
    // destination stays), and the model's reset map.
    begin
      bit [31:0] rd;
      bit        err;
      access (1'b1, 16 * region_a + 8, 32'(dest), rd, err);
      if (err) fail("disable of the first region answered err");
      access (1'b1, 16 * region_b + 8, 32'(dest), rd, err);
      if (err) fail("disable of the second region answered err");
    end
    void'(ori_model_axi_dpi_pkg::ori_model_axi_reset_map(env.cfg_idx));
    final_checks();
  endtask

endclass
