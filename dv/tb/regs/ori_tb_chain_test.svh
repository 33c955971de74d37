// ori_tb_chain_test: ori_cfg with a chain of n ori_chain_stop instances and node models
// (register specification, "Status chain"), driven over APB through CHAIN_*. Every access is
// checked end to end: the request word on the master's output, which node model sees it and
// in which cycle, the response word on the master's input (fields and cycle), and
// CHAIN_STATUS and CHAIN_RDATA. Expected outcome of (node, offset): node >= n: no stop takes
// it, time-out; offset >= 0x800 or an absent node: err from the stop; otherwise the node's
// answer. Steps: every stop and node kind, absent nodes, busy-cycle counts against the
// specification (RESULT lines), done and err clearing, overrun, back-to-back accesses, a
// random phase with random APB idle cycles and node latencies, a node that never answers
// (time-out, later accesses to that stop time out, its late response dropped), late responses
// against a new access to the same stop (the master's address compare), a late response that
// meets a forwarded word (the stop's hold register), and reset with an access open and with a
// word on the chain.
class ori_tb_chain_test;

  string name;
  ori_apb_manager mgr;
  ori_tb_chain_sw sw;
  virtual ori_tb_regs_ctl_if ctl;
  int unsigned n;
  int unsigned timeout;
  virtual ori_tb_chain_if link[];  // 0: master output, k: stop k-1 output
  ori_tb_router_node rtr[];
  ori_tb_ni_node ni[];
  bit has_router[];
  bit has_ni[];
  int unsigned num_random = 300;
  int unsigned errors;
  int unsigned checks;
  bit overrun_exp;
  // Words seen on every link (all_q[k] for link k) while record_all is set
  ori_tb_chain_obs_t all_q[][$];
  bit record_all;
  bit stray_ok;  // words of other accesses may reach the master
  int unsigned cnt_kind[3];
  int unsigned cnt_served_late;
  int unsigned cnt_forwarded_late;

  localparam int unsigned KindNode = 0;
  localparam int unsigned KindStopErr = 1;
  localparam int unsigned KindTimeout = 2;

  function new(string name_val, ori_apb_manager mgr_val, virtual ori_tb_regs_ctl_if ctl_val,
               int unsigned n_val);
    this.name          = name_val;
    this.mgr           = mgr_val;
    this.ctl           = ctl_val;
    this.n             = n_val;
    this.timeout       = 64 + 4 * n_val;
    sw                 = new({name_val, ".sw"}, mgr_val);
    link               = new[n_val + 1];
    rtr                = new[n_val];
    ni                 = new[n_val];
    has_router         = new[n_val];
    has_ni             = new[n_val];
    all_q              = new[n_val + 1];
    errors             = 0;
    checks             = 0;
    overrun_exp        = 1'b0;
    record_all         = 1'b0;
    stray_ok           = 1'b0;
    cnt_kind           = '{0, 0, 0};
    cnt_served_late    = 0;
    cnt_forwarded_late = 0;
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function int unsigned node_errors();
    int unsigned total;
    total = sw.errors;
    for (int unsigned k = 0; k < n; k++) total += rtr[k].errors + ni[k].errors;
    return total;
  endfunction

  task monitor();
    forever begin
      @(posedge link[0].clk_i);
      for (int unsigned k = 0; k <= n; k++) begin
        ori_pkg::chain_t w;
        w = link[k].word;
        if (w.valid === 1'b1) begin
          if ($isunknown(w)) fail($sformatf("unknown bits in a word on link %0d", k));
          if (record_all) all_q[k].push_back('{w, link[k].cycle});
        end else if (w.valid !== 1'b0 && ctl.rst_n === 1'b1) begin
          fail($sformatf("unknown valid on link %0d at cycle %0d", k, link[k].cycle));
        end
      end
    end
  endtask

  function void clear_obs();
    for (int unsigned k = 0; k <= n; k++) all_q[k].delete();
  endfunction

  function int unsigned kind_of(int unsigned node, bit [11:0] addr);
    if (node >= n) return KindTimeout;
    if (addr >= NodeEnd) return KindStopErr;
    if (addr < RouterBase) return has_ni[node] ? KindNode : KindStopErr;
    return has_router[node] ? KindNode : KindStopErr;
  endfunction

  function ori_tb_node_model model_of(int unsigned node, bit [11:0] addr);
    if (addr < RouterBase) return ni[node];
    return rtr[node];
  endfunction

  function bit same_sizes(int unsigned a[], int unsigned b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function bit m_ack_known(int unsigned node, bit [11:0] addr);
    ori_tb_node_model mm;
    mm = model_of(node, addr);
    return mm.log_q.size() > 0;
  endfunction

  function void log_sizes(output int unsigned sizes[]);
    sizes = new[2 * n];
    for (int unsigned k = 0; k < n; k++) begin
      sizes[2*k]   = rtr[k].log_q.size();
      sizes[2*k+1] = ni[k].log_q.size();
    end
  endfunction

  // Wait until no word is on the chain and no node access is open (after time-outs).
  task drain(int unsigned cycles);
    repeat (cycles) @(posedge ctl.clk_i);
  endtask

  // One access with every check. Returns the read data and err seen by software.
  task do_access(input int unsigned node, input bit [11:0] addr, input bit write,
                 input bit [31:0] wdata, output bit [31:0] rdata, output bit err);
    int unsigned                prev_sizes   [];
    int unsigned                post_sizes   [];
    int unsigned                kind;
    int unsigned                s;
    bit                  [31:0] status;
    ori_tb_node_access_t        acc;
    ori_tb_node_model           m;
    ori_pkg::chain_t            w;
    ori_tb_chain_obs_t          back         [$ ];
    int unsigned                target;
    int unsigned                delay;
    int unsigned                expect_cycle;
    string                      what;
    what = $sformatf("%s node %0d offset 0x%03h", write ? "write" : "read", node, addr);
    kind = kind_of(node, addr);
    cnt_kind[kind]++;
    log_sizes(prev_sizes);
    clear_obs();
    record_all = 1'b1;
    sw.access(node, addr, write, wdata, rdata, err, status);
    // The response word may arrive in the cycle CHAIN_STATUS shows it; wait for the monitor.
    @(posedge ctl.clk_i);
    record_all = 1'b0;
    log_sizes(post_sizes);
    check(!status[StatusBusy] && status[StatusDone] && status[StatusOverrun] == overrun_exp,
          $sformatf("%s: CHAIN_STATUS 0x%08h", what, status));
    check(status[31:4] == '0, $sformatf("%s: CHAIN_STATUS reserved bits 0x%08h", what, status));
    // Request word on the master's output
    check(all_q[0].size() == 1, $sformatf(
          "%s: %0d words on the master's output", what, all_q[0].size()));
    if (all_q[0].size() == 0) return;
    w = all_q[0][0].word;
    s = all_q[0][0].cycle;
    check(
        !w.rsp && w.write == write && int'(w.node) == int'(node) && w.addr == addr &&
          w.data == (write ? wdata : 32'h0),
        $sformatf(
        "%s: request word rsp %0b write %0b node %0d addr 0x%03h data 0x%08h",
        what,
        w.rsp,
        w.write,
        w.node,
        w.addr,
        w.data
        ));
    // The word of this access on the master's input; with stray_ok others may be there too.
    foreach (all_q[n][i]) begin
      if (int'(all_q[n][i].word.node) == int'(node) && all_q[n][i].word.addr == addr &&
          all_q[n][i].word.write == write) begin
        back.push_back(all_q[n][i]);
      end
    end
    if (!stray_ok) begin
      check(all_q[n].size() == 1, $sformatf(
            "%s: %0d words on the master's input", what, all_q[n].size()));
    end
    check(back.size() == 1, $sformatf(
          "%s: %0d words of this access on the master's input", what, back.size()));
    if (back.size() == 0) return;
    w     = back[0].word;
    // A stray word that reached the answering stop in the cycle its answer was ready went
    // first (forwarding priority): it then reaches the master in the cycle the answer would
    // have, and the answer one cycle later.
    delay = 0;
    if (kind == KindNode && m_ack_known(node, addr)) begin
      ori_tb_node_model mm;
      mm           = model_of(node, addr);
      expect_cycle = mm.log_q[$].ack_cycle + n - node;
    end else begin
      expect_cycle = s + n;
    end
    if (stray_ok) begin
      foreach (all_q[n][i]) begin
        if (all_q[n][i].cycle == expect_cycle && all_q[n][i].word != w) delay = 1;
      end
    end
    unique case (kind)
      KindNode: begin
        m      = model_of(node, addr);
        target = 2 * node + ((addr < RouterBase) ? 1 : 0);
        for (int unsigned i = 0; i < 2 * n; i++) begin
          int unsigned want;
          want = prev_sizes[i] + ((i == target) ? 1 : 0);
          check(post_sizes[i] == want, $sformatf(
                "%s: %0d accesses at %s %0d",
                what,
                post_sizes[i] - prev_sizes[i],
                i[0] ? "NI" : "router",
                i / 2
                ));
        end
        if (m.log_q.size() == 0) return;
        acc = m.log_q[$];
        check(
            acc.write == write && acc.addr == addr && (!write || acc.wdata == wdata), $sformatf(
            "%s: node saw write %0b addr 0x%03h wdata 0x%08h", what, acc.write, acc.addr, acc.wdata
            ));
        check(
            acc.req_cycle == s + node, $sformatf(
            "%s: node req in cycle %0d, request word left the master in %0d", what, acc.req_cycle, s
            ));
        check(
            w.valid && w.rsp && w.err == acc.err && int'(w.node) == int'(node) &&
              w.addr == addr && w.write == write && w.data == (write ? 32'h0 : acc.rdata),
            $sformatf(
            "%s: response word rsp %0b err %0b node %0d addr 0x%03h data 0x%08h",
            what,
            w.rsp,
            w.err,
            w.node,
            w.addr,
            w.data
            ));
        check(back[0].cycle == acc.ack_cycle + n - node + delay, $sformatf(
              "%s: response at the master in cycle %0d, node ack in %0d",
              what,
              back[0].cycle,
              acc.ack_cycle
              ));
        check(err == acc.err, $sformatf("%s: err %0b, node answered %0b", what, err, acc.err));
        if (!write) begin
          check(rdata == acc.rdata, $sformatf(
                "%s: CHAIN_RDATA 0x%08h, node answered 0x%08h", what, rdata, acc.rdata));
        end
      end
      KindStopErr: begin
        check(same_sizes(post_sizes, prev_sizes), $sformatf(
              "%s: a node saw an access the stop answers", what));
        check(
            w.rsp && w.err && int'(w.node) == int'(node) && w.addr == addr &&
              w.write == write && w.data == 32'h0,
            $sformatf(
            "%s: response word rsp %0b err %0b node %0d addr 0x%03h data 0x%08h",
            what,
            w.rsp,
            w.err,
            w.node,
            w.addr,
            w.data
            ));
        check(back[0].cycle == s + n + delay, $sformatf(
              "%s: err response at the master in cycle %0d, request left in %0d",
              what,
              back[0].cycle,
              s
              ));
        check(err, $sformatf("%s: no err", what));
        if (!write) check(rdata == 0, $sformatf("%s: CHAIN_RDATA 0x%08h", what, rdata));
      end
      default: begin
        check(same_sizes(post_sizes, prev_sizes), $sformatf(
              "%s: a node saw an access for no stop", what));
        check(!w.rsp && w.node == 5'(node) && w.addr == addr, $sformatf(
              "%s: the word on the master's input is not the unanswered request", what));
        check(back[0].cycle == s + n, $sformatf(
              "%s: unanswered request back in cycle %0d, left in %0d", what, back[0].cycle, s));
        check(err, $sformatf("%s: no err after the time-out", what));
      end
    endcase
  endtask

  // Busy cycles of one access, counted from the request word on the master's output to the
  // first cycle a CHAIN_STATUS read shows busy low. Back-to-back reads see every second cycle;
  // the access runs twice with the reads shifted by one cycle, which gives the exact count.
  task measure_busy(input int unsigned node, input bit [11:0] addr, input bit write,
                    input bit [31:0] wdata, output int lo, output int hi);
    bit          [31:0] status;
    int unsigned        s;
    int                 last_busy;
    int                 first_idle;
    int unsigned        polls;
    lo           = -1000000;
    hi           = 1000000;
    mgr.idle_min = 0;
    mgr.idle_max = 0;
    for (int unsigned ph = 0; ph < 2; ph++) begin
      sw.write_reg(RegChainAddr, chain_addr_value(node, addr));
      if (write) sw.write_reg(RegChainWdata, wdata);
      clear_obs();
      record_all = 1'b1;
      sw.write_reg(RegChainCmd, {30'h0, write, 1'b1});
      mgr.idle(ph);
      polls = 0;
      do begin
        sw.read_reg(RegChainStatus, status);
        polls++;
        if (status[StatusBusy]) last_busy = int'(mgr.last_cycle);
      end while (status[StatusBusy] && polls < 1000);
      first_idle = int'(mgr.last_cycle);
      record_all = 1'b0;
      if (all_q[0].size() != 1) begin
        fail($sformatf("busy count: %0d request words", all_q[0].size()));
        return;
      end
      s = all_q[0][0].cycle;
      if (polls == 1) last_busy = int'(s) - 1;
      if (first_idle <= int'(s)) begin
        fail($sformatf(
             "busy count: CHAIN_STATUS idle in cycle %0d, request word in %0d", first_idle, s));
      end
      if (last_busy + 1 - int'(s) > lo) lo = last_busy + 1 - int'(s);
      if (first_idle - int'(s) < hi) hi = first_idle - int'(s);
      drain(4 * n);
    end
  endtask

  task check_busy(string figure, int unsigned node, bit [11:0] addr, bit write, int unsigned want);
    int lo;
    int hi;
    measure_busy(node, addr, write, $urandom(), lo, hi);
    check(lo == hi, $sformatf("%s: busy count not resolved: %0d to %0d", figure, lo, hi));
    check(lo == int'(want), $sformatf("%s: busy %0d cycles, specification %0d", figure, lo, want));
    $display("RESULT %s %0d cycles target == %0d", figure, lo, want);
  endtask

  function bit [11:0] rand_router_entry();
    return RouterBase + 12'(4 * $urandom_range(2 * n - 1));
  endfunction

  function bit [11:0] rand_ni_reg();
    return 12'(16 * $urandom_range(15) + 4 * $urandom_range(2));
  endfunction

  function bit [31:0] rand_wdata(bit [11:0] addr);
    bit [31:0] d;
    d = $urandom();
    if (addr < RouterBase && addr[3:2] == 2'd2 && $urandom_range(3) != 0) begin
      d[4:0] = 5'($urandom_range(n - 1));  // mostly a legal destination
    end
    if (addr >= RouterBase && $urandom_range(3) != 0) d[ori_pkg::RouteTblInjBit] = 1'b0;
    return d;
  endfunction

  task reset_dut();
    ctl.rst_n <= 1'b0;
    repeat (4) @(posedge ctl.clk_i);
    ctl.rst_n <= 1'b1;
    mgr.wait_reset();
    overrun_exp = 1'b0;
  endtask

  task step_every_stop();
    bit [31:0] rdata;
    bit        err;
    bit [11:0] a;
    for (int unsigned k = 0; k < n; k++) begin
      a = rand_router_entry();
      do_access(k, a, 1'b1, rand_wdata(a), rdata, err);
      do_access(k, a, 1'b0, 32'h0, rdata, err);
      do_access(k, RouterBase + 12'(8 * n), 1'b0, 32'h0, rdata, err);  // dst beyond count
      a = rand_ni_reg();
      do_access(k, a, 1'b1, rand_wdata(a), rdata, err);
      do_access(k, a, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'h00C, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'h3FC, 1'b1, $urandom(), rdata, err);
      do_access(k, 12'h800, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hFFC, 1'b1, $urandom(), rdata, err);
      do_access(k, 12'(12'h800 + 4 * $urandom_range(511)), 1'b0, 32'h0, rdata, err);
    end
    for (int unsigned k = n; k < 32 && k < n + 3; k++) begin
      do_access(k, RouterBase, 1'b0, 32'h0, rdata, err);
    end
    do_access(31, 12'h000, 1'b1, $urandom(), rdata, err);
  endtask

  task step_busy_counts();
    int unsigned rk;
    int unsigned nk;
    int unsigned ek;
    // Farthest stop with a router, a stop with an NI, a stop that answers err itself
    rk = n - 1;
    while (!has_router[rk]) rk--;
    nk = n - 1;
    while (!has_ni[nk]) nk--;
    ek = 0;
    while (has_ni[ek]) ek++;
    for (int unsigned k = 0; k < n; k++) begin
      rtr[k].lat_min = 1;
      rtr[k].lat_max = 1;
      ni[k].lat_min  = 1;
      ni[k].lat_max  = 1;
    end
    check_busy($sformatf("chain_busy_router_n%0d", n), rk, rand_router_entry(), 1'b0, n + 2);
    check_busy($sformatf("chain_busy_router_stop0_n%0d", n), 0, rand_router_entry(), 1'b1, n + 2);
    check_busy($sformatf("chain_busy_ni_lat1_n%0d", n), nk, rand_ni_reg(), 1'b0, n + 2);
    ni[nk].lat_min = 2;
    ni[nk].lat_max = 2;
    check_busy($sformatf("chain_busy_ni_lat2_n%0d", n), nk, rand_ni_reg(), 1'b0, n + 3);
    ni[nk].lat_min = 1;
    ni[nk].lat_max = 1;
    check_busy($sformatf("chain_busy_stop_err_n%0d", n), ek, 12'h000, 1'b0, n + 1);
    check_busy($sformatf("chain_busy_timeout_n%0d", n), n, RouterBase, 1'b0, timeout);
  endtask

  task step_done_err_overrun();
    bit [31:0] status;
    bit [31:0] rdata;
    bit        err;
    // After a time-out: done and err set; the next go clears both.
    do_access(n, RouterBase, 1'b0, 32'h0, rdata, err);
    sw.start(n, RouterBase + 4, 1'b0, 32'h0);
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h1, $sformatf(
          "CHAIN_STATUS 0x%08h right after a go, expected busy only", status));
    // The request word of this access leaves now; record only what follows.
    repeat (2) @(posedge ctl.clk_i);
    // A go while busy: overrun, the access in progress is kept.
    clear_obs();
    record_all = 1'b1;
    sw.start(0, RouterBase, 1'b1, 32'h5);
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h9, $sformatf("CHAIN_STATUS 0x%08h after a go while busy", status));
    sw.wait_idle(status);
    record_all = 1'b0;
    check(status == 32'hE, $sformatf("CHAIN_STATUS 0x%08h at the end of the time-out", status));
    check(all_q[0].size() == 0, "a go while busy sent a request word");
    overrun_exp = 1'b1;
    // Sticky across accesses; CHAIN_CLEAR without bit 3 keeps it, with bit 3 clears it.
    do_access(0, RouterBase, 1'b0, 32'h0, rdata, err);
    sw.write_reg(RegChainClear, 32'hFFFF_FFF7);
    sw.read_reg(RegChainStatus, status);
    check(status[StatusOverrun], "overrun cleared by CHAIN_CLEAR without bit 3");
    sw.write_reg(RegChainClear, ClearOverrun);
    sw.read_reg(RegChainStatus, status);
    check(!status[StatusOverrun] && status[StatusDone], $sformatf(
          "CHAIN_STATUS 0x%08h after CHAIN_CLEAR overrun", status));
    overrun_exp = 1'b0;
    // Several gos during one access; CHAIN_RDATA keeps the last completed read across a write.
    sw.start(n, RouterBase, 1'b0, 32'h0);
    repeat (3) sw.write_reg(RegChainCmd, 32'h3);
    sw.wait_idle(status);
    check(status == 32'hE, $sformatf("CHAIN_STATUS 0x%08h after three gos while busy", status));
    sw.write_reg(RegChainClear, ClearOverrun);
    do_access(0, RouterBase, 1'b0, 32'h0, rdata, err);
    begin
      bit [31:0] rdata2;
      do_access(0, RouterBase + 4, 1'b1, 32'h3, rdata2, err);
      sw.read_reg(RegChainRdata, rdata2);
      check(rdata2 == rdata, $sformatf(
            "CHAIN_RDATA 0x%08h after a write, last read 0x%08h", rdata2, rdata));
    end
  endtask

  task rand_target(output int unsigned node, output bit [11:0] addr);
    int unsigned pick;
    pick = $urandom_range(99);
    node = $urandom_range(n - 1);
    if (pick < 35) addr = rand_router_entry();
    else if (pick < 65) addr = rand_ni_reg();
    else if (pick < 72) addr = 12'(16 * $urandom_range(15) + 12);
    else if (pick < 76) addr = 12'($urandom_range(12'h3FF, 12'h100)) & 12'hFFC;
    else if (pick < 84) addr = 12'($urandom_range(12'h7FF, int'(RouterBase) + 8 * n));
    else if (pick < 95) addr = 12'($urandom_range(12'hFFF, 12'h800));
    else begin
      node = $urandom_range(31, n);
      addr = 12'($urandom());
    end
  endtask

  task step_random(int unsigned count, int unsigned idle_max, int unsigned lat_max);
    int unsigned        node;
    bit          [11:0] addr;
    bit                 write;
    bit          [31:0] rdata;
    bit                 err;
    mgr.idle_min = 0;
    mgr.idle_max = idle_max;
    for (int unsigned k = 0; k < n; k++) begin
      rtr[k].lat_min = 1;
      rtr[k].lat_max = lat_max;
      ni[k].lat_min  = 1;
      ni[k].lat_max  = lat_max;
    end
    for (int unsigned i = 0; i < count; i++) begin
      rand_target(node, addr);
      if (node >= n && n == 32) node = 0;
      write = 1'($urandom());
      do_access(node, addr, write, rand_wdata(addr), rdata, err);
    end
    mgr.idle_max = 0;
  endtask

  // A node that never answers: its stop stays open, accesses to it time out, a request for
  // it that arrives while open is forwarded and times out too; the late answer is dropped.
  task step_mute();
    int unsigned        k;
    bit          [11:0] a;
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    k = n / 2;
    while (!has_router[k]) k++;
    a                    = RouterBase + 12'h004;
    rtr[k].never_addr[a] = 1'b1;
    check_busy($sformatf("chain_busy_mute_node_n%0d", n), k, a, 1'b0, timeout);
    // The stop is open: an access to another register there is forwarded and times out.
    clear_obs();
    record_all = 1'b1;
    sw.access(k, RouterBase + 12'h008, 1'b0, 32'h0, rdata, err, status);
    @(posedge ctl.clk_i);
    record_all = 1'b0;
    check(status == 32'h6, $sformatf("access to an open stop: CHAIN_STATUS 0x%08h", status));
    check(all_q[n].size() == 1 && !all_q[n][0].word.rsp,
          "access to an open stop: the request did not come back unanswered");
    // Release the answer: it returns to an idle master and changes nothing.
    clear_obs();
    record_all = 1'b1;
    rtr[k].release_ack();
    drain(2 * n + 4);
    record_all = 1'b0;
    check(all_q[n].size() == 1 && all_q[n][0].word.rsp && all_q[n][0].word.addr == a,
          "the late answer of the mute node did not return to the master");
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h6, $sformatf("CHAIN_STATUS 0x%08h after a late answer", status));
    rtr[k].never_addr.delete(a);
    do_access(k, a, 1'b0, 32'h0, rdata, err);
  endtask

  // Late answers against a new access to the same stop: served when the stop closed prev_sizes
  // the new request arrived (then the late word must not complete it: address compare),
  // forwarded and timed out otherwise.
  task step_late_same_stop();
    int unsigned        k;
    bit          [11:0] a;
    bit          [11:0] b;
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    k = 0;
    while (!has_router[k]) k++;
    a = RouterBase + 12'h008;
    b = RouterBase + 12'h00C;
    for (int unsigned d = 0; d < 48; d += 2) begin
      ori_tb_node_access_t acc_a;
      int unsigned         x;
      int unsigned         nb;
      rtr[k].slow_lat[a] = timeout + d;
      nb                 = rtr[k].log_q.size();
      sw.access(k, a, 1'b0, 32'h0, rdata, err, status);
      check(status == 32'h6, $sformatf(
            "late answer (d %0d): CHAIN_STATUS 0x%08h for the slow node", d, status));
      clear_obs();
      record_all = 1'b1;
      sw.access(k, b, 1'b0, 32'h0, rdata, err, status);
      drain(timeout + 2 * n);
      record_all = 1'b0;
      acc_a      = rtr[k].log_q[nb];
      if (all_q[k].size() == 0) begin
        fail("late answer: request word not seen at the stop");
        continue;
      end
      x = all_q[k][0].cycle;  // the new request at the stop
      if (acc_a.ack_cycle < x) begin
        cnt_served_late++;
        check(rtr[k].log_q.size() == nb + 2 && rtr[k].log_q[$].addr == b, $sformatf(
              "late answer (d %0d): the stop, closed again, did not take the request", d));
        check(!err && rdata == rtr[k].log_q[$].rdata && status == 32'h2, $sformatf(
              "late answer (d %0d): status 0x%08h rdata 0x%08h, node answered 0x%08h",
              d,
              status,
              rdata,
              rtr[k].log_q[$].rdata
              ));
      end else begin
        cnt_forwarded_late++;
        check(rtr[k].log_q.size() == nb + 1, $sformatf(
              "late answer (d %0d): the open stop took a request", d));
        check(err && status == 32'h6, $sformatf(
              "late answer (d %0d): status 0x%08h for a request the open stop forwarded", d, status
              ));
      end
    end
    rtr[k].slow_lat.delete(a);
    check(cnt_served_late > 0 && cnt_forwarded_late > 0, $sformatf(
          "late answers: %0d served, %0d forwarded; both cases expected",
          cnt_served_late,
          cnt_forwarded_late
          ));
    do_access(k, b, 1'b0, 32'h0, rdata, err);
  endtask

  // The late answer of stop k is ready in the cycle a forwarded word arrives there: the
  // forwarded word goes first, the answer leaves in the next cycle.
  task step_hold();
    int unsigned        k;
    int unsigned        j;
    bit          [11:0] a;
    bit          [31:0] rdata;
    bit                 err;
    int unsigned        x;
    k = 1;
    while (!has_router[k]) k++;
    j = n - 1;
    while (!has_router[j]) j--;
    a                    = RouterBase + 12'h010;
    rtr[k].watch_addr[a] = 1'b1;
    rtr[k].watch_vif     = link[k-1];
    rtr[k].watch_node    = k - 1;
    begin
      bit [31:0] status;
      sw.access(k, a, 1'b0, 32'h0, rdata, err, status);  // no word passes meanwhile
      check(status == 32'h6, $sformatf("hold: CHAIN_STATUS 0x%08h for the waiting node", status));
    end
    check(rtr[k].is_open(), "hold: the node answered before a word passed");
    stray_ok = 1'b1;
    do_access(j, RouterBase, 1'b0, 32'h0, rdata, err);  // passes stop k: full checks
    stray_ok = 1'b0;
    check(!rtr[k].is_open(), "hold: the node did not answer when the word passed");
    // all_q of the last do_access holds stop k's output: forwarded request, then the answer.
    x = rtr[k].log_q[$].ack_cycle;
    check(all_q[k+1].size() >= 2, "hold: fewer than two words left stop k");
    if (all_q[k+1].size() >= 2) begin
      check(!all_q[k+1][0].word.rsp && all_q[k+1][0].cycle == x + 1, $sformatf(
            "hold: forwarded request left stop k in cycle %0d, ack in %0d", all_q[k+1][0].cycle, x
            ));
      check(all_q[k+1][1].word.rsp && all_q[k+1][1].word.addr == a && all_q[k+1][1].cycle == x + 2,
            $sformatf(
            "hold: held answer left stop k in cycle %0d (rsp %0b addr 0x%03h), ack in %0d",
            all_q[k+1][1].cycle,
            all_q[k+1][1].word.rsp,
            all_q[k+1][1].word.addr,
            x
            ));
    end
    rtr[k].watch_addr.delete(a);
    rtr[k].watch_vif = null;
    do_access(k, a, 1'b0, 32'h0, rdata, err);
  endtask

  // Reset with an access open at a stop, and with a word on its way along the chain.
  task step_reset();
    int unsigned        k;
    bit          [11:0] a;
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    k = n - 2;
    while (!has_router[k]) k--;
    a                    = RouterBase + 12'h014;
    rtr[k].never_addr[a] = 1'b1;
    sw.start(k, a, 1'b0, 32'h0);
    drain(n + 8);
    check(rtr[k].is_open(), "reset: the mute access is not open");
    reset_dut();
    rtr[k].never_addr.delete(a);
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h0, $sformatf("CHAIN_STATUS 0x%08h after reset with an access open", status
          ));
    do_access(k, a, 1'b0, 32'h0, rdata, err);
    // A word in the middle of the chain
    sw.start(n, RouterBase, 1'b0, 32'h0);
    drain(n / 2 + 2);
    reset_dut();
    clear_obs();
    record_all = 1'b1;
    drain(2 * n + 4);
    record_all = 1'b0;
    for (int unsigned l = 0; l <= n; l++) begin
      check(all_q[l].size() == 0, $sformatf("reset: a word on link %0d after reset", l));
    end
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h0, $sformatf("CHAIN_STATUS 0x%08h after reset with a word in flight", status
          ));
    for (int unsigned i = 0; i < 20; i++) begin
      int unsigned        node;
      bit          [11:0] addr;
      rand_target(node, addr);
      do_access(node, addr, 1'($urandom()), rand_wdata(addr), rdata, err);
    end
  endtask

  task spawn_models(int unsigned k);
    ori_tb_router_node r;
    ori_tb_ni_node     m;
    r = rtr[k];
    m = ni[k];
    fork
      r.run();
      m.run();
    join_none
  endtask

  task run();
    bit [31:0] status;
    // The node models drive their responses from the first edge, also through reset.
    for (int unsigned k = 0; k < n; k++) spawn_models(k);
    reset_dut();
    fork
      monitor();
    join_none
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h0, $sformatf("CHAIN_STATUS 0x%08h after reset", status));
    step_every_stop();
    step_busy_counts();
    step_done_err_overrun();
    step_random(60, 0, 1);  // back to back: no idle cycles, polling right post_sizes each go
    step_random(num_random, 4, 4);
    step_mute();
    step_late_same_stop();
    step_hold();
    step_reset();
    drain(timeout);
    $display("%s: %0d accesses (%0d node, %0d stop err, %0d time-out), %0d checks", name,
             sw.num_access, cnt_kind[KindNode], cnt_kind[KindStopErr], cnt_kind[KindTimeout],
             checks);
    $display("%s: late answers %0d served after the stop closed, %0d forwarded", name,
             cnt_served_late, cnt_forwarded_late);
  endtask

endclass
