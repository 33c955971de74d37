// ori_tb_chain_test: ori_cfg with a chain of n ori_chain_stop instances and node models
// (register specification, "Status chain"), driven over APB through CHAIN_*. Every access is
// checked end to end: the request word on the master's output, which node model sees it and
// in which cycle, the response word on the master's input (fields and cycle), and
// CHAIN_STATUS and CHAIN_RDATA. Expected outcome of (node, offset): node >= n: no stop takes
// it, the request word returns unanswered and the access ends at once with err; offset >=
// 0xC00 or an absent node: err from the stop; otherwise the answer of the node of the offset
// (0x000 - 0x3FF NI, 0x400 - 0x7FF router, 0x800 - 0xBFF counter node). The access tag of
// every request word is checked: it flips after an access that ended by time-out and at no
// other time (the first request after reset sets the reference), and every response word
// carries the tag of its request. Steps: every stop and node kind, absent nodes, busy-cycle
// counts against the specification (RESULT lines), done and err clearing, overrun while a
// mute node holds the access, back-to-back accesses, a random phase with random APB idle
// cycles and node latencies, a node that never answers (time-out, a later access to the open
// stop returns unanswered, its late response dropped), late responses against a new access to
// another register of the same stop (the master's address compare), a read that times out on
// a slow node followed at once by a retry of the same register (the tag), a late response
// that meets a forwarded word (the stop's hold register), and reset with an access open and
// with a word on the chain.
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
  ori_tb_cnt_node cnt[];
  bit has_router[];
  bit has_ni[];
  bit has_cnt[];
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
  int unsigned cnt_retry[4];  // tag retry outcomes, see step_tag_retry
  // Access tag: the expected tag of the next request word, known after the first one
  bit tag_known;
  bit tag_exp;
  bit tag_manual;  // the monitor leaves the tag check to the step (step_tag_retry)
  int unsigned num_tag_checks;
  int unsigned num_timeouts;

  localparam int unsigned KindNode = 0;
  localparam int unsigned KindStopErr = 1;
  localparam int unsigned KindUnanswered = 2;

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
    cnt                = new[n_val];
    has_router         = new[n_val];
    has_ni             = new[n_val];
    has_cnt            = new[n_val];
    all_q              = new[n_val + 1];
    errors             = 0;
    checks             = 0;
    overrun_exp        = 1'b0;
    record_all         = 1'b0;
    stray_ok           = 1'b0;
    cnt_kind           = '{0, 0, 0};
    cnt_served_late    = 0;
    cnt_forwarded_late = 0;
    cnt_retry          = '{0, 0, 0, 0};
    tag_known          = 1'b0;
    tag_exp            = 1'b0;
    tag_manual         = 1'b0;
    num_tag_checks     = 0;
    num_timeouts       = 0;
  endfunction

  // Called by a step after an access that ended by time-out: the next request carries the
  // other tag.
  function void note_timeout();
    tag_exp = !tag_exp;
    num_timeouts++;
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
    for (int unsigned k = 0; k < n; k++) total += rtr[k].errors + ni[k].errors + cnt[k].errors;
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
          if (k == 0 && w.rsp === 1'b0 && ctl.rst_n === 1'b1 && !tag_manual) begin
            if (tag_known) begin
              num_tag_checks++;
              if (w.tag !== tag_exp) begin
                fail($sformatf(
                     "request word in cycle %0d (node %0d addr 0x%03h) with tag %0b, expected %0b",
                     link[0].cycle,
                     w.node,
                     w.addr,
                     w.tag,
                     tag_exp
                     ));
              end
            end
            tag_known = 1'b1;
            tag_exp   = w.tag;
          end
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
    if (node >= n) return KindUnanswered;
    if (addr >= NodeEnd) return KindStopErr;
    if (addr < RouterBase) return has_ni[node] ? KindNode : KindStopErr;
    if (addr >= CntBase) return has_cnt[node] ? KindNode : KindStopErr;
    return has_router[node] ? KindNode : KindStopErr;
  endfunction

  function ori_tb_node_model model_of(int unsigned node, bit [11:0] addr);
    if (addr < RouterBase) return ni[node];
    if (addr >= CntBase) return cnt[node];
    return rtr[node];
  endfunction

  // Index of a node model in log_sizes: 3 * stop + 0 router, 1 NI, 2 counter node.
  function int unsigned model_index(int unsigned node, bit [11:0] addr);
    if (addr < RouterBase) return 3 * node + 1;
    if (addr >= CntBase) return 3 * node + 2;
    return 3 * node;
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
    sizes = new[3 * n];
    for (int unsigned k = 0; k < n; k++) begin
      sizes[3*k]   = rtr[k].log_q.size();
      sizes[3*k+1] = ni[k].log_q.size();
      sizes[3*k+2] = cnt[k].log_q.size();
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
          all_q[n][i].word.write == write && all_q[n][i].word.tag == w.tag) begin
        back.push_back(all_q[n][i]);
      end
    end
    if (!stray_ok) begin
      check(all_q[n].size() == 1, $sformatf(
            "%s: %0d words on the master's input", what, all_q[n].size()));
    end
    check(back.size() == 1, $sformatf(
          "%s: %0d words with the node, addr, write and tag %0b of this access at the master",
          what,
          back.size(),
          w.tag
          ));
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
        target = model_index(node, addr);
        for (int unsigned i = 0; i < 3 * n; i++) begin
          int unsigned want;
          want = prev_sizes[i] + ((i == target) ? 1 : 0);
          check(post_sizes[i] == want, $sformatf(
                "%s: %0d accesses at %s %0d",
                what,
                post_sizes[i] - prev_sizes[i],
                (i % 3 == 0) ? "router" : (i % 3 == 1) ? "NI" : "counter node",
                i / 3
                ));
        end
        if (m.log_q.size() == 0) return;
        acc = m.log_q[$];
        check(
            acc.write == write && acc.addr == addr && (!write || acc.wdata == wdata), $sformatf(
            "%s: node saw write %0b addr 0x%03h wdata 0x%08h", what, acc.write, acc.addr, acc.wdata
            ));
        // The stop's request register: req one cycle after the word reaches the stop.
        check(acc.req_cycle == s + node + 1, $sformatf(
              "%s: node req in cycle %0d, request word left the master in %0d (expected %0d)",
              what,
              acc.req_cycle,
              s,
              s + node + 1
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
        check(!w.rsp && w.node == 5'(node) && w.addr == addr && w.data == all_q[0][0].word.data,
              $sformatf("%s: the word on the master's input is not the unanswered request", what));
        check(back[0].cycle == s + n, $sformatf(
              "%s: unanswered request back in cycle %0d, left in %0d", what, back[0].cycle, s));
        check(err, $sformatf("%s: no err for the unanswered request", what));
      end
    endcase
  endtask

  // Busy cycles of one access, counted from the request word on the master's output to the
  // first cycle a CHAIN_STATUS read shows busy low. Back-to-back reads see every second cycle;
  // the access runs twice with the reads shifted by one cycle, which gives the exact count.
  // times_out: the access ends by time-out (the tag flips after each run). rel: a mute node
  // released after the first run, so that its stop is closed again for the second run (an
  // access to an open stop returns unanswered at once).
  task measure_busy(input int unsigned node, input bit [11:0] addr, input bit write,
                    input bit [31:0] wdata, input bit times_out, input ori_tb_node_model rel,
                    output int lo, output int hi);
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
      if (times_out) note_timeout();
      if (rel != null && ph == 0) rel.release_ack();
      drain(4 * n);
    end
  endtask

  task check_busy(string figure, int unsigned node, bit [11:0] addr, bit write, int unsigned want,
                  bit times_out = 1'b0, ori_tb_node_model rel = null);
    int lo;
    int hi;
    measure_busy(node, addr, write, $urandom(), times_out, rel, lo, hi);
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

  // A register of the counter node's table (register specification, "Performance counters").
  function bit [11:0] rand_cnt_reg();
    bit [11:0] a;
    do a = 12'(12'h800 + 4 * $urandom_range(42)); while (cnt_word_kind(a) == CntWordNone);
    return a;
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
    tag_known   = 1'b0;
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
      // Counter node: a register, NI_CTRL, a write of a read-only register, an unmapped word,
      // an unaligned offset, the ends of its range; then the stop's own range from 0xC00 up
      a = rand_cnt_reg();
      do_access(k, a, 1'b0, 32'h0, rdata, err);
      do_access(k, a, 1'b1, $urandom(), rdata, err);
      do_access(k, CntBase, 1'b0, 32'h0, rdata, err);
      do_access(k, CntNiCtrl, 1'b1, 32'h1, rdata, err);
      do_access(k, CntNiCtrl, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'h854, 1'b0, 32'h0, rdata, err);
      do_access(k, CntGated + 12'h2, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hBFC, 1'b1, $urandom(), rdata, err);
      do_access(k, 12'(12'h800 + 4 * $urandom_range(255)), 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hC00, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hFFC, 1'b1, $urandom(), rdata, err);
      do_access(k, 12'(12'hC00 + 4 * $urandom_range(255)), 1'b0, 32'h0, rdata, err);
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
    int unsigned ck;
    int unsigned xk;
    // Farthest stop with a router, a stop with an NI, a stop that answers err itself
    rk = n - 1;
    while (!has_router[rk]) rk--;
    nk = n - 1;
    while (!has_ni[nk]) nk--;
    ek = 0;
    while (has_ni[ek]) ek++;
    ck = n - 1;
    while (!has_cnt[ck]) ck--;
    xk = 0;
    while (has_cnt[xk]) xk++;
    for (int unsigned k = 0; k < n; k++) begin
      rtr[k].lat_min = 1;
      rtr[k].lat_max = 1;
      ni[k].lat_min  = 1;
      ni[k].lat_max  = 1;
      cnt[k].lat_min = 1;
      cnt[k].lat_max = 1;
    end
    // Register specification, "Latency": N + 2 + L for a node that acknowledges L cycles
    // after req, N + 1 for an err of the stop itself and for a request that returns unanswered.
    check_busy($sformatf("chain_busy_router_n%0d", n), rk, rand_router_entry(), 1'b0, n + 3);
    check_busy($sformatf("chain_busy_router_stop0_n%0d", n), 0, rand_router_entry(), 1'b1, n + 3);
    check_busy($sformatf("chain_busy_ni_lat1_n%0d", n), nk, rand_ni_reg(), 1'b0, n + 3);
    ni[nk].lat_min = 2;
    ni[nk].lat_max = 2;
    check_busy($sformatf("chain_busy_ni_lat2_n%0d", n), nk, rand_ni_reg(), 1'b0, n + 4);
    ni[nk].lat_min = 1;
    ni[nk].lat_max = 1;
    check_busy($sformatf("chain_busy_stop_err_n%0d", n), ek, 12'h000, 1'b0, n + 1);
    // The counter node acknowledges one cycle after req: N + 3, as a router
    check_busy($sformatf("chain_busy_cnt_n%0d", n), ck, rand_cnt_reg(), 1'b0, n + 3);
    check_busy($sformatf("chain_busy_cnt_absent_n%0d", n), xk, CntGated, 1'b0, n + 1);
    check_busy($sformatf("chain_busy_top_range_n%0d", n), ck, 12'hC00, 1'b0, n + 1);
    check_busy($sformatf("chain_busy_no_stop_n%0d", n), n, RouterBase, 1'b0, n + 1);
  endtask

  // Done and err after an unanswered request; the next go clears both. A mute node holds an
  // access busy for the whole time-out, so that gos while busy can be made: overrun, no
  // request word, the access in progress kept; overrun sticky until CHAIN_CLEAR bit 3.
  task step_done_err_overrun();
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    int unsigned        k;
    bit          [11:0] a;
    k = n - 1;
    while (!has_router[k]) k--;
    a                    = RouterBase + 12'h01C;
    rtr[k].never_addr[a] = 1'b1;
    do_access(n, RouterBase, 1'b0, 32'h0, rdata, err);
    check(err, "an unanswered request ended without err");
    sw.start(k, a, 1'b0, 32'h0);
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
    note_timeout();
    check(status == 32'hE, $sformatf("CHAIN_STATUS 0x%08h at the end of the time-out", status));
    check(all_q[0].size() == 0, "a go while busy sent a request word");
    // The mute node answers now: its late answer returns to the idle master and is dropped.
    rtr[k].release_ack();
    drain(2 * n + 4);
    sw.read_reg(RegChainStatus, status);
    check(status == 32'hE, $sformatf("CHAIN_STATUS 0x%08h after the late answer", status));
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
    sw.start(k, a, 1'b0, 32'h0);
    repeat (3) sw.write_reg(RegChainCmd, 32'h3);
    sw.wait_idle(status);
    note_timeout();
    check(status == 32'hE, $sformatf("CHAIN_STATUS 0x%08h after three gos while busy", status));
    rtr[k].release_ack();
    drain(2 * n + 4);
    rtr[k].never_addr.delete(a);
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
    else if (pick < 80) addr = 12'($urandom_range(12'h7FF, int'(RouterBase) + 8 * n));
    else if (pick < 87) addr = rand_cnt_reg();
    else if (pick < 91) addr = 12'($urandom_range(12'hBFF, 12'h800));
    else if (pick < 95) addr = 12'($urandom_range(12'hFFF, 12'hC00));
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
      cnt[k].lat_min = 1;
      cnt[k].lat_max = lat_max;
    end
    for (int unsigned i = 0; i < count; i++) begin
      rand_target(node, addr);
      if (node >= n && n == 32) node = 0;
      write = 1'($urandom());
      do_access(node, addr, write, rand_wdata(addr), rdata, err);
    end
    mgr.idle_max = 0;
  endtask

  // A node that never answers: its stop stays open and the access ends by the time-out
  // (measured twice, the node released between the runs so that the second run finds the stop
  // closed); then a request for the open stop is forwarded and returns unanswered at once, and
  // the late answer, released at last, is dropped by the idle master.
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
    check_busy($sformatf("chain_busy_mute_node_n%0d", n), k, a, 1'b0, timeout, 1'b1, rtr[k]);
    check(rtr[k].is_open(), "mute node: the second run did not leave the stop open");
    // The stop is open: an access to another register there returns unanswered at once.
    check_busy($sformatf("chain_busy_open_stop_n%0d", n), k, RouterBase + 12'h008, 1'b0, n + 1);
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
    if (all_q[n].size() == 1) begin
      check(all_q[n][0].word.tag != tag_exp, "the late answer carries the current access tag");
    end
    sw.read_reg(RegChainStatus, status);
    check(status == 32'h6, $sformatf("CHAIN_STATUS 0x%08h after a late answer", status));
    rtr[k].never_addr.delete(a);
    do_access(k, a, 1'b0, 32'h0, rdata, err);
  endtask

  // Late answers against a new access to another register of the same stop: served when the
  // stop closed before the new request arrived (then the late word must not complete it:
  // address compare), and otherwise forwarded and returned unanswered (err at once).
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
      note_timeout();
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
        check(all_q[n].size() > 0 && !all_q[n][0].word.rsp && all_q[n][0].word.addr == b, $sformatf(
              "late answer (d %0d): the forwarded request did not return first", d));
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

  // The access tag: a read of register a at stop k on a slow node, followed at once by a
  // retry of the same register (CHAIN_CMD go as soon as CHAIN_STATUS shows the first access
  // ended). Every read of a returns new data (fresh_addr), so the late response and the retry's
  // response differ. The node's latency for the first read sweeps across the time-out; from
  // the cycle r_a that the first response reaches the master's input (request in cycle s):
  //   0 in time: r_a <= s + 64 + 4 * N - 1, the first read completes with its data
  //   1 late, master idle: the late response arrives before the retry starts and is dropped
  //   2 late, retry busy: the stop closed before the retry arrived, so the late response (old
  //     tag) reaches the master during the retry; the retry must complete with its own data
  //   3 stop still open: the retry is forwarded and returns unanswered, err at once
  // Outcome 2 is the one the tag exists for and must occur.
  task step_tag_retry();
    int unsigned        k;
    bit          [11:0] a;
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    k = n / 2 - 1;
    while (!has_router[k]) k++;
    a                    = RouterBase + 12'h018;
    rtr[k].fresh_addr[a] = 32'h0;
    mgr.idle_min         = 0;
    mgr.idle_max         = 0;
    tag_manual           = 1'b1;
    for (int unsigned d = 0; d < n + 16; d++) begin
      ori_tb_node_access_t        acc1;
      ori_tb_node_access_t        acc2;
      ori_pkg::chain_t            req1;
      ori_pkg::chain_t            req2;
      int unsigned                nb;
      int unsigned                s1;
      int unsigned                s2;
      int unsigned                r_a;
      int unsigned                x;
      int unsigned                outcome;
      int                         i_late;
      int                         i_own;
      bit                  [31:0] status1;
      string                      what;
      what                = $sformatf("tag retry (latency %0d)", timeout - n - 4 + d);
      rtr[k].slow_next[a] = timeout - n - 4 + d;
      nb                  = rtr[k].log_q.size();
      clear_obs();
      record_all = 1'b1;
      sw.start(k, a, 1'b0, 32'h0);
      sw.wait_idle(status1);
      sw.write_reg(RegChainCmd, 32'h1);  // the retry: CHAIN_ADDR unchanged
      sw.wait_idle(status);
      sw.read_reg(RegChainRdata, rdata);
      drain(timeout + 2 * n);
      record_all = 1'b0;
      if (all_q[0].size() != 2 || all_q[k].size() < 2 || rtr[k].log_q.size() <= nb) begin
        fail($sformatf(
             "%s: %0d request words, %0d at the stop, %0d node accesses",
             what,
             all_q[0].size(),
             all_q[k].size(),
             rtr[k].log_q.size() - nb
             ));
        continue;
      end
      req1   = all_q[0][0].word;
      req2   = all_q[0][1].word;
      s1     = all_q[0][0].cycle;
      s2     = all_q[0][1].cycle;
      x      = all_q[k][1].cycle;
      acc1   = rtr[k].log_q[nb];
      // The first response on the master's input: node, addr and tag of the first request.
      i_late = -1;
      foreach (all_q[n][i]) begin
        if (i_late < 0 && all_q[n][i].word.rsp && all_q[n][i].word.tag == req1.tag &&
            all_q[n][i].word.addr == a) begin
          i_late = i;
        end
      end
      if (i_late < 0) begin
        fail($sformatf("%s: the first read's response never reached the master", what));
        continue;
      end
      r_a = all_q[n][i_late].cycle;
      check(all_q[n][i_late].word.data == acc1.rdata && !all_q[n][i_late].word.err, $sformatf(
            "%s: first response data 0x%08h, node answered 0x%08h",
            what,
            all_q[n][i_late].word.data,
            acc1.rdata
            ));
      if (r_a <= s1 + timeout - 1) outcome = 0;
      else if (r_a < s2) outcome = 1;
      else if (acc1.ack_cycle < x) outcome = 2;
      else outcome = 3;
      cnt_retry[outcome]++;
      // The tags of both requests, checked here since the first one's outcome decides the
      // second one's tag.
      check(!tag_known || req1.tag == tag_exp, $sformatf(
            "%s: first request with tag %0b, expected %0b", what, req1.tag, tag_exp));
      num_tag_checks += 2;
      tag_known = 1'b1;
      tag_exp   = req1.tag;
      if (outcome == 0) begin
        check(status1 == 32'h2, $sformatf("%s: in time, CHAIN_STATUS 0x%08h", what, status1));
        check(req2.tag == req1.tag, $sformatf("%s: tag changed after an access in time", what));
      end else begin
        note_timeout();
        check(status1 == 32'h6, $sformatf("%s: late, CHAIN_STATUS 0x%08h", what, status1));
        check(req2.tag != req1.tag, $sformatf("%s: the retry kept the tag of a time-out", what));
      end
      if (outcome == 3) begin
        check(rtr[k].log_q.size() == nb + 1, $sformatf("%s: the open stop took the retry", what));
        check(status == 32'h6, $sformatf(
              "%s: retry at the open stop, CHAIN_STATUS 0x%08h", what, status));
        continue;
      end
      // Outcomes 0, 1, 2: the stop takes the retry and the retry completes with its own data.
      if (rtr[k].log_q.size() != nb + 2) begin
        fail($sformatf("%s: %0d node accesses, expected 2", what, rtr[k].log_q.size() - nb));
        continue;
      end
      acc2 = rtr[k].log_q[nb+1];
      check(acc2.rdata != acc1.rdata, $sformatf("%s: two reads with the same data", what));
      i_own = -1;
      foreach (all_q[n][i]) begin
        if (all_q[n][i].word.rsp && all_q[n][i].word.tag == req2.tag &&
            all_q[n][i].word.addr == a && all_q[n][i].cycle >= s2) begin
          i_own = i;
        end
      end
      check(i_own >= 0, $sformatf("%s: no response of the retry on the master's input", what));
      check(status == 32'h2, $sformatf("%s: retry CHAIN_STATUS 0x%08h", what, status));
      check(rdata == acc2.rdata, $sformatf(
            "%s: retry CHAIN_RDATA 0x%08h, retry answered 0x%08h, late response 0x%08h",
            what,
            rdata,
            acc2.rdata,
            acc1.rdata
            ));
      if (outcome == 2 && i_own >= 0) begin
        check(r_a < all_q[n][i_own].cycle, $sformatf(
              "%s: late response in cycle %0d not before the retry's response in %0d",
              what,
              r_a,
              all_q[n][i_own].cycle
              ));
      end
    end
    rtr[k].fresh_addr.delete(a);
    tag_manual = 1'b0;
    $display("%s: tag retry outcomes: %0d in time, %0d late with the master idle, %0d late %s",
             name, cnt_retry[0], cnt_retry[1], cnt_retry[2],
             $sformatf("during the retry, %0d at the open stop", cnt_retry[3]));
    check(cnt_retry[2] > 0, "tag retry: no late response reached the master during a retry");
    check(cnt_retry[0] > 0 && cnt_retry[3] > 0,
          "tag retry: the sweep missed the in-time or open-stop case");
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
      note_timeout();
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
    ori_tb_cnt_node    c;
    r = rtr[k];
    m = ni[k];
    c = cnt[k];
    fork
      r.run();
      m.run();
      c.run();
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
    step_tag_retry();
    step_hold();
    step_reset();
    drain(timeout);
    $display("%s: %0d accesses (%0d node, %0d stop err, %0d unanswered), %0d checks", name,
             sw.num_access, cnt_kind[KindNode], cnt_kind[KindStopErr], cnt_kind[KindUnanswered],
             checks);
    $display("%s: late answers %0d served after the stop closed, %0d forwarded", name,
             cnt_served_late, cnt_forwarded_late);
    $display("%s: %0d request tags checked, %0d accesses ended by time-out", name, num_tag_checks,
             num_timeouts);
  endtask

endclass
