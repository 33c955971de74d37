// ori_axi_monitor: passive observer of an ori_axi_if. Rebuilds transactions from the
// handshakes (W beats attributed to AWs in order, B and R to the oldest outstanding
// transaction of their ID and direction), puts completed ones into done_q, and counts beats
// and busy cycles per channel for utilization figures. It drives nothing.
// AXI5 (axi5 set by the environment for an interface with the extensions): WPOISON and RPOISON
// of every beat are recorded in the items (wpoison, rpoison), and the check bits that the
// fabric drives are checked against the reference model in every cycle their valid is high,
// on every lane whatever the strobes: with fabric_is_mgr (the monitor of an SI port) AWADDRCHK,
// ARADDRCHK and WDATACHK, otherwise (the monitor of an MI port) RDATACHK. Each cycle with a
// wrong check bit adds one to chk_errors and is reported with $error (the first 20; printed
// as expected instead when chk_expected is set, for a self-check of the agents).
class ori_axi_monitor;

  string name;
  virtual ori_axi_if vif;
  ori_axi_item aw_q[$];  // AWs waiting for W beats
  ori_axi_item wbeat_q[$];  // W beats that arrived before their AW
  ori_axi_item wr_os[int][$];  // writes waiting for B, per ID
  ori_axi_item rd_os[int][$];  // reads waiting for R, per ID
  ori_axi_item done_q[$];
  // Counters: handshakes per channel and cycles with valid high
  int unsigned n_aw;
  int unsigned n_w;
  int unsigned n_b;
  int unsigned n_ar;
  int unsigned n_r;
  int unsigned r_valid_cycles;
  int unsigned w_valid_cycles;
  int unsigned first_r_cycle;
  int unsigned last_r_cycle;
  int unsigned first_w_cycle;
  int unsigned last_w_cycle;
  bit record;  // keep transactions in done_q
  bit trace;  // print every handshake (+axi_trace)
  // AXI5
  bit axi5;
  bit fabric_is_mgr;  // the fabric drives AW, AR and W here (an SI port)
  int unsigned addr_w;
  int unsigned strb_w;
  int unsigned chk_errors;
  int unsigned chk_cycles;  // cycles whose check bits were checked
  bit chk_expected;  // wrong check bits are expected (a self-check of the agents): no $error

  function new(string name, virtual ori_axi_if vif);
    this.name     = name;
    this.vif      = vif;
    record        = 1'b1;
    trace         = $test$plusargs("axi_trace");
    axi5          = 1'b0;
    fabric_is_mgr = 1'b0;
    addr_w        = 32;
    strb_w        = 8;
    chk_errors    = 0;
    chk_cycles    = 0;
    chk_expected  = 1'b0;
    reset_counts();
  endfunction

  function void reset_counts();
    n_aw           = 0;
    n_w            = 0;
    n_b            = 0;
    n_ar           = 0;
    n_r            = 0;
    r_valid_cycles = 0;
    w_valid_cycles = 0;
    first_r_cycle  = 0;
    last_r_cycle   = 0;
    first_w_cycle  = 0;
    last_w_cycle   = 0;
  endfunction

  function void clear();
    aw_q.delete();
    wbeat_q.delete();
    wr_os.delete();
    rd_os.delete();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      clock_edge();
    end
  endtask

  // The work of one rising clock edge: cleared while in reset, else one step. run() calls it
  // at every edge; a bench may call it from a process of its own at the same edges instead,
  // as for ori_axi_manager::clock_edge.
  function void clock_edge();
    if (!vif.rst_ni) clear();
    else step();
  endfunction

  function void step();
    ori_axi_item it;
    if (trace) print_handshakes();
    if (axi5) check_chk();
    if (vif.r_valid) r_valid_cycles++;
    if (vif.w_valid) w_valid_cycles++;
    if (vif.aw_valid && vif.aw_ready) begin
      it          = new();
      it.is_write = 1'b1;
      it.id       = vif.aw_id;
      it.addr     = vif.aw_addr;
      it.len      = vif.aw_len;
      it.size     = vif.aw_size;
      it.burst    = vif.aw_burst;
      it.t_addr   = vif.cycle;
      aw_q.push_back(it);
      wr_os[int'(it.id)].push_back(it);
      n_aw++;
    end
    if (vif.w_valid && vif.w_ready) begin
      if (n_w == 0) first_w_cycle = vif.cycle;
      last_w_cycle = vif.cycle;
      n_w++;
      it = new();
      it.wdata.push_back(vif.w_data);
      it.wstrb.push_back(vif.w_strb);
      it.rlast.push_back(vif.w_last);
      it.wpoison.push_back(axi5 ? vif.w_poison : '0);
      wbeat_q.push_back(it);
    end
    attribute_w();
    if (vif.ar_valid && vif.ar_ready) begin
      it          = new();
      it.is_write = 1'b0;
      it.id       = vif.ar_id;
      it.addr     = vif.ar_addr;
      it.len      = vif.ar_len;
      it.size     = vif.ar_size;
      it.burst    = vif.ar_burst;
      it.t_addr   = vif.cycle;
      rd_os[int'(it.id)].push_back(it);
      n_ar++;
    end
    if (vif.b_valid && vif.b_ready) begin
      n_b++;
      if (wr_os.exists(int'(vif.b_id)) && wr_os[int'(vif.b_id)].size() > 0) begin
        it = wr_os[int'(vif.b_id)].pop_front();
        it.resp.push_back(vif.b_resp);
        it.t_done = vif.cycle;
        it.done   = 1'b1;
        if (record) done_q.push_back(it);
      end
    end
    if (vif.r_valid && vif.r_ready) begin
      if (n_r == 0) first_r_cycle = vif.cycle;
      last_r_cycle = vif.cycle;
      n_r++;
      if (rd_os.exists(int'(vif.r_id)) && rd_os[int'(vif.r_id)].size() > 0) begin
        it = rd_os[int'(vif.r_id)][0];
        it.rdata.push_back(vif.r_data);
        it.resp.push_back(vif.r_resp);
        it.rlast.push_back(vif.r_last);
        it.rpoison.push_back(axi5 ? vif.r_poison : '0);
        if (vif.r_last) begin
          void'(rd_os[int'(vif.r_id)].pop_front());
          it.t_done = vif.cycle;
          it.done   = 1'b1;
          if (record) done_q.push_back(it);
        end
      end
    end
  endfunction

  // Check bits the fabric drives in the ending cycle, against the model's.
  function void check_chk();
    bit [   MaxStrbW-1:0] bad;
    bit [MaxAddrChkW-1:0] abad;
    if (fabric_is_mgr) begin
      if (vif.aw_valid) begin
        chk_cycles++;
        abad = ori_axi5::addr_bad(vif.aw_addr, vif.aw_addrchk, addr_w);
        if (abad != '0)
          chk_fail($sformatf(
                   "AWADDRCHK 0x%0h of AWADDR 0x%0h: bytes 0x%0h wrong",
                   vif.aw_addrchk,
                   vif.aw_addr,
                   abad
                   ));
      end
      if (vif.ar_valid) begin
        chk_cycles++;
        abad = ori_axi5::addr_bad(vif.ar_addr, vif.ar_addrchk, addr_w);
        if (abad != '0)
          chk_fail($sformatf(
                   "ARADDRCHK 0x%0h of ARADDR 0x%0h: bytes 0x%0h wrong",
                   vif.ar_addrchk,
                   vif.ar_addr,
                   abad
                   ));
      end
      if (vif.w_valid) begin
        chk_cycles++;
        bad = ori_axi5::data_bad(vif.w_data, vif.w_datachk, strb_w);
        if (bad != '0)
          chk_fail($sformatf(
                   "WDATACHK 0x%0h of WDATA 0x%0h (WSTRB 0x%0h): %s0x%0h",
                   vif.w_datachk,
                   vif.w_data,
                   vif.w_strb,
                   "lanes ",
                   bad
                   ));
      end
    end else if (vif.r_valid) begin
      chk_cycles++;
      bad = ori_axi5::data_bad(vif.r_data, vif.r_datachk, strb_w);
      if (bad != '0)
        chk_fail($sformatf(
                 "RDATACHK 0x%0h of RDATA 0x%0h (RID 0x%0h): lanes 0x%0h",
                 vif.r_datachk,
                 vif.r_data,
                 vif.r_id,
                 bad
                 ));
    end
  endfunction

  function void chk_fail(string msg);
    chk_errors++;
    if (chk_expected) $display("%s: cycle %0d: %s (expected)", name, vif.cycle, msg);
    else if (chk_errors <= 20) $error("%s: cycle %0d: %s", name, vif.cycle, msg);
  endfunction

  function void print_handshakes();
    if (vif.aw_valid && vif.aw_ready) begin
      $display("%0d %s AW id=%0h addr=%0h len=%0d size=%0d burst=%0d", vif.cycle, name, vif.aw_id,
               vif.aw_addr, vif.aw_len, vif.aw_size, vif.aw_burst);
    end
    if (vif.w_valid && vif.w_ready) begin
      $display("%0d %s W strb=%0h last=%0d", vif.cycle, name, vif.w_strb, vif.w_last);
    end
    if (vif.b_valid && vif.b_ready) begin
      $display("%0d %s B id=%0h resp=%0d", vif.cycle, name, vif.b_id, vif.b_resp);
    end
    if (vif.ar_valid && vif.ar_ready) begin
      $display("%0d %s AR id=%0h addr=%0h len=%0d size=%0d burst=%0d", vif.cycle, name, vif.ar_id,
               vif.ar_addr, vif.ar_len, vif.ar_size, vif.ar_burst);
    end
    if (vif.r_valid && vif.r_ready) begin
      $display("%0d %s R id=%0h resp=%0d last=%0d", vif.cycle, name, vif.r_id, vif.r_resp,
               vif.r_last);
    end
  endfunction

  // Moves W beats into the oldest AW that still needs them, up to WLAST.
  function void attribute_w();
    ori_axi_item it;
    while (aw_q.size() > 0 && wbeat_q.size() > 0) begin
      it = wbeat_q.pop_front();
      aw_q[0].wdata.push_back(it.wdata[0]);
      aw_q[0].wstrb.push_back(it.wstrb[0]);
      aw_q[0].wpoison.push_back(it.wpoison[0]);
      aw_q[0].w_beats++;
      if (it.rlast[0]) begin
        aw_q[0].w_done = 1'b1;
        void'(aw_q.pop_front());
      end
    end
  endfunction

endclass
