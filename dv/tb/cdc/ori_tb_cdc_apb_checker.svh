// ori_tb_cdc_apb_checker: APB4 manager on the configuration side, register model with random
// wait states on the NoC side, and checks for ori_apb_cdc, from the clock-domain crossing
// document (ori_apb_cdc) and the APB4 protocol:
//   every configuration-side transfer appears exactly once on the NoC side, with the same
//   address, write data, strobe, protection and direction, in a setup phase followed by an
//   access phase whose signals stay stable until pready; one transfer at a time (no NoC-side
//   transfer without a configuration-side transfer waiting for it);
//   the configuration side completes only after the NoC-side transfer, with its prdata (reads)
//   and pslverr.
// Register model: 256 words at paddr[9:2]; an address with bit 12 set answers pslverr and is
// not written; writes honour pstrb. Each side is driven and sampled Skew after its own rising
// edge; a handshake is decided at the next rising edge.
class ori_tb_cdc_apb_checker #(
    int unsigned AddrW = 32,
    int unsigned DataW = 32
);
  localparam int unsigned MaxReports = 10;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned NumRegs = 256;
  localparam int unsigned ErrAddrBit = 12;
  localparam realtime Skew = 50ps;

  typedef struct {
    logic             write;
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] wdata;
    logic [StrbW-1:0] strb;
    logic [2:0]       prot;
  } xfer_t;

  typedef struct {
    logic [DataW-1:0] rdata;
    logic             slverr;
  } resp_t;

  virtual ori_tb_cdc_apb_if #(AddrW, DataW) vif;
  string tag;
  int unsigned errors;
  logic [DataW-1:0] regs[NumRegs];
  // Transfers issued on the configuration side and not yet seen on the NoC side
  xfer_t pending[$];
  // Responses given on the NoC side and not yet returned on the configuration side
  resp_t responses[$];
  int unsigned noc_max_wait;  // wait states 0 to this
  // Counters
  int unsigned num_cfg;
  int unsigned num_noc;
  int unsigned num_reads;
  int unsigned num_writes;
  int unsigned num_slverr;
  int unsigned num_waited;  // NoC transfers with wait states
  int unsigned num_back_to_back;
  int unsigned lat_min;
  int unsigned lat_max;

  function new(virtual ori_tb_cdc_apb_if #(AddrW, DataW) bench_if, string name);
    vif              = bench_if;
    tag              = name;
    errors           = 0;
    noc_max_wait     = 5;
    num_cfg          = 0;
    num_noc          = 0;
    num_reads        = 0;
    num_writes       = 0;
    num_slverr       = 0;
    num_waited       = 0;
    num_back_to_back = 0;
    lat_min          = '1;
    lat_max          = 0;
    foreach (regs[i]) regs[i] = DataW'($urandom);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= MaxReports) $error("%s at %0t: %s", tag, $time, msg);
  endfunction

  function automatic string xfer_str(xfer_t x);
    string dir;
    dir = x.write ? "write" : "read";
    return $sformatf("%s addr %h wdata %h strb %b prot %b", dir, x.addr, x.wdata, x.strb, x.prot);
  endfunction

  function automatic resp_t model_access(xfer_t x);
    resp_t       r;
    logic  [7:0] idx;
    idx      = x.addr[9:2];
    r.slverr = x.addr[ErrAddrBit];
    r.rdata  = regs[idx];
    if (x.write && !r.slverr) begin
      for (int unsigned b = 0; b < StrbW; b++) begin
        if (x.strb[b]) regs[idx][8*b+:8] = x.wdata[8*b+:8];
      end
    end
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // NoC side: the register block.
  // ------------------------------------------------------------------------------------------
  task automatic noc_side();
    bit          in_xfer;  // a setup phase was seen, the access not yet complete
    bit          access_seen;
    bit          pready_q;
    int unsigned wait_left;
    xfer_t       cur;
    xfer_t       seen;
    resp_t       resp;
    in_xfer     = 1'b0;
    access_seen = 1'b0;
    pready_q    = 1'b0;
    wait_left   = 0;
    forever begin
      @(posedge vif.noc_clk);
      if (access_seen && pready_q) begin
        resp = model_access(cur);
        responses.push_back(resp);
        in_xfer = 1'b0;
        num_noc++;
        if (cur.write) num_writes++;
        else num_reads++;
        if (resp.slverr) num_slverr++;
      end
      #(Skew);
      pready_q    = 1'b0;
      access_seen = 1'b0;
      if (vif.noc_rst_n && !$isunknown(vif.noc_psel) && vif.noc_psel) begin
        seen.write = vif.noc_pwrite;
        seen.addr  = vif.noc_paddr;
        seen.wdata = vif.noc_pwdata;
        seen.strb  = vif.noc_pstrb;
        seen.prot  = vif.noc_pprot;
        if (!vif.noc_penable) begin
          // Setup phase: a new transfer, only while one waits on the configuration side.
          if (in_xfer) fail("NoC side: setup phase inside a transfer");
          if (pending.size() == 0) begin
            fail($sformatf("NoC side: transfer without a request (%s)", xfer_str(seen)));
          end else begin
            cur = pending.pop_front();
            if (seen.write !== cur.write || seen.addr !== cur.addr || seen.prot !== cur.prot ||
                (cur.write && (seen.wdata !== cur.wdata || seen.strb !== cur.strb))) begin
              fail($sformatf("NoC side: %s, expected %s", xfer_str(seen), xfer_str(cur)));
            end
          end
          in_xfer   = 1'b1;
          wait_left = $urandom_range(3) == 0 ? 0 : $urandom_range(noc_max_wait);
          if (wait_left != 0) num_waited++;
        end else begin
          // Access phase: the setup phase came first and the signals are unchanged.
          if (!in_xfer) begin
            fail("NoC side: access phase without a setup phase");
          end else if (seen.write !== cur.write || seen.addr !== cur.addr ||
                       seen.prot !== cur.prot ||
                       (cur.write && (seen.wdata !== cur.wdata || seen.strb !== cur.strb))) begin
            fail($sformatf("NoC side: access phase changed to %s", xfer_str(seen)));
          end
          access_seen = 1'b1;
          if (wait_left == 0) pready_q = 1'b1;
          else wait_left--;
        end
      end else if (vif.noc_rst_n && $isunknown(vif.noc_psel)) begin
        fail("NoC side: psel unknown out of reset");
      end else if (in_xfer && vif.noc_rst_n) begin
        fail("NoC side: psel fell before pready");
      end
      vif.noc_pready  = pready_q;
      vif.noc_pslverr = pready_q ? cur.addr[ErrAddrBit] : 1'($urandom);
      vif.noc_prdata  = pready_q ? regs[int'(cur.addr[9:2])] : DataW'($urandom);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Configuration side: the APB4 manager, one transfer.
  // ------------------------------------------------------------------------------------------
  // Called Skew after a configuration-clock edge; returns Skew after the completing edge.
  task automatic cfg_transfer(bit back_to_back);
    xfer_t                   x;
    resp_t                   exp;
    int unsigned             cycles;
    logic                    rdy;
    logic        [DataW-1:0] rdata;
    logic                    slverr;
    x.write         = 1'($urandom);
    x.addr          = AddrW'({$urandom_range(7) == 0, 2'b00, 8'($urandom), 2'b00});
    x.wdata         = DataW'($urandom);
    x.strb          = StrbW'($urandom);
    x.prot          = 3'($urandom);
    // Setup phase
    vif.cfg_psel    = 1'b1;
    vif.cfg_penable = 1'b0;
    vif.cfg_pwrite  = x.write;
    vif.cfg_paddr   = x.addr;
    vif.cfg_pwdata  = x.wdata;
    vif.cfg_pstrb   = x.strb;
    vif.cfg_pprot   = x.prot;
    pending.push_back(x);
    num_cfg++;
    if (back_to_back) num_back_to_back++;
    @(posedge vif.cfg_clk);
    #(Skew);
    // Access phase until pready; the values sampled now are those of the next edge.
    vif.cfg_penable = 1'b1;
    cycles          = 1;
    #1ps;
    rdy    = vif.cfg_pready;
    rdata  = vif.cfg_prdata;
    slverr = vif.cfg_pslverr;
    while (rdy !== 1'b1 && cycles <= 200) begin
      if ($isunknown(rdy)) fail("pready unknown in the access phase");
      @(posedge vif.cfg_clk);
      cycles++;
      #(Skew);
      rdy    = vif.cfg_pready;
      rdata  = vif.cfg_prdata;
      slverr = vif.cfg_pslverr;
    end
    // The completing edge
    @(posedge vif.cfg_clk);
    if (rdy !== 1'b1) begin
      fail($sformatf("no pready within 200 configuration cycles (%s)", xfer_str(x)));
    end else if (responses.size() == 0) begin
      fail($sformatf("pready before the NoC-side transfer completed (%s)", xfer_str(x)));
    end else begin
      exp = responses.pop_front();
      if (slverr !== exp.slverr) begin
        fail($sformatf("pslverr %b, expected %b (%s)", slverr, exp.slverr, xfer_str(x)));
      end
      if (!x.write && rdata !== exp.rdata) begin
        fail($sformatf("prdata %h, expected %h (%s)", rdata, exp.rdata, xfer_str(x)));
      end
    end
    if (pending.size() != 0) fail("transfer completed but not seen on the NoC side");
    if (cycles < lat_min) lat_min = cycles;
    if (cycles > lat_max) lat_max = cycles;
    #(Skew);
    vif.cfg_penable = 1'b0;
    vif.cfg_psel    = 1'b0;
    vif.cfg_pwdata  = DataW'($urandom);
    vif.cfg_paddr   = AddrW'($urandom);
  endtask

  task automatic run(int unsigned num);
    vif.cfg_psel    = 1'b0;
    vif.cfg_penable = 1'b0;
    vif.cfg_pwrite  = 1'b0;
    vif.cfg_paddr   = '0;
    vif.cfg_pwdata  = '0;
    vif.cfg_pstrb   = '0;
    vif.cfg_pprot   = '0;
    vif.noc_pready  = 1'b0;
    vif.noc_prdata  = '0;
    vif.noc_pslverr = 1'b0;
    fork
      noc_side();
    join_none
    @(posedge vif.cfg_clk);
    #(Skew);
    for (int unsigned i = 0; i < num; i++) begin
      int unsigned idle;
      // Zero wait states for the first fifth, random wait states after; idle cycles between
      // transfers 0 (back to back) to 2.
      noc_max_wait = (i < num / 5) ? 0 : 5;
      idle         = (i == 0) ? 1 : $urandom_range(2);
      repeat (idle) begin
        @(posedge vif.cfg_clk);
        #(Skew);
      end
      cfg_transfer(idle == 0);
    end
    repeat (10) @(posedge vif.cfg_clk);
    if (num_noc != num_cfg) begin
      fail($sformatf(
           "%0d transfers on the configuration side, %0d on the NoC side", num_cfg, num_noc));
    end
    if (responses.size() != 0) fail("responses left over on the NoC side");
    $display("INFO %s: %0d transfers (%0d reads, %0d writes, %0d pslverr)", tag, num_cfg,
             num_reads, num_writes, num_slverr);
    $display("INFO %s: %0d with NoC wait states, %0d back to back", tag, num_waited,
             num_back_to_back);
    $display("INFO %s: setup phase to pready: %0d to %0d configuration cycles", tag, lat_min,
             lat_max);
    if (num_reads == 0 || num_writes == 0 || num_slverr == 0 || num_waited == 0 ||
        num_back_to_back == 0) begin
      fail("cover: a read, a write, a pslverr, a wait state and a back-to-back transfer each");
    end
  endtask
endclass
