// ori_tb_chain_test: ori_cfg with a chain of n ori_chain_stop instances and node models
// (register specification, "Status chain", "Node register window"), driven over APB through
// the node register window: one transfer at 0x20000 + 0x1000 * node + offset is one chain
// access. Every access is checked end to end: the request word on the master's output, which
// node model sees it and in which cycle, the response word on the master's input (fields and
// cycle), the transfer's PSLVERR, PRDATA and PREADY cycle, NODE_ERR (the flag of the failure,
// none after a good access) and NODE_ERR_ADDR. Expected outcome of (node, offset): node >= n:
// no stop takes it, the request word returns unanswered and the access ends at once with
// PSLVERR (NODE_ERR.unanswered); offset >= 0xC00 or an absent node: err from the stop
// (NODE_ERR.node_err); otherwise the answer of the node of the offset (0x000 - 0x3FF NI,
// 0x400 - 0x7FF router, 0x800 - 0xBFF counter node). The access tag of every request word is
// checked: it flips after an access that ended by time-out and at no other time (the first
// request after reset sets the reference), and every response word carries the tag of its
// request. Steps: every stop and node kind, absent nodes, chain busy and PREADY wait counts
// against the specification (RESULT lines), failures and NODE_ERR, back-to-back accesses, a
// random phase with random APB idle cycles and node latencies, a node that never answers
// (time-out, a later access to the open stop returns unanswered, its late response dropped),
// late responses against a new access to another register of the same stop (the master's
// address compare), a read that times out on a slow node followed at once by a retry of the
// same register (the tag), a late response that meets a forwarded word (the stop's hold
// register), and reset with an access open and with a word on the chain.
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
  bit has_link[];
  ori_tb_link_node lnk[];
  int unsigned num_random = 300;
  int unsigned errors;
  int unsigned checks;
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

  // Register specification, "Latency" and "Node register window": the window access starts
  // in the first access-phase cycle, the request word leaves in the next one, the master is
  // busy from then to the cycle its ending word arrives, and PREADY comes one cycle after the
  // last busy cycle. So PREADY is high WindowEnd cycles after the ending word is on the
  // master's input, and a transfer has busy + WindowWaitExtra PREADY-low cycles.
  localparam int WindowEnd = 1;
  localparam int WindowWaitExtra = 1;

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
    has_link           = new[n_val];
    lnk                = new[n_val];
    all_q              = new[n_val + 1];
    errors             = 0;
    checks             = 0;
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
    for (int unsigned k = 0; k < n; k++) begin
      total += rtr[k].errors + ni[k].errors + cnt[k].errors + lnk[k].errors;
    end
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
    if (addr >= NodeEnd) return has_link[node] ? KindNode : KindStopErr;
    if (addr < RouterBase) return has_ni[node] ? KindNode : KindStopErr;
    if (addr >= CntBase) return has_cnt[node] ? KindNode : KindStopErr;
    return has_router[node] ? KindNode : KindStopErr;
  endfunction

  function ori_tb_node_model model_of(int unsigned node, bit [11:0] addr);
    if (addr < RouterBase) return ni[node];
    if (addr >= NodeEnd) return lnk[node];
    if (addr >= CntBase) return cnt[node];
    return rtr[node];
  endfunction

  // Index of a node model in log_sizes: 4 * stop + 0 router, 1 NI, 2 counter node, 3 link log.
  function int unsigned model_index(int unsigned node, bit [11:0] addr);
    if (addr < RouterBase) return 4 * node + 1;
    if (addr >= NodeEnd) return 4 * node + 3;
    if (addr >= CntBase) return 4 * node + 2;
    return 4 * node;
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
    sizes = new[4 * n];
    for (int unsigned k = 0; k < n; k++) begin
      sizes[4*k]   = rtr[k].log_q.size();
      sizes[4*k+1] = ni[k].log_q.size();
      sizes[4*k+2] = cnt[k].log_q.size();
      sizes[4*k+3] = lnk[k].log_q.size();
    end
  endfunction

  // Wait until no word is on the chain and no node access is open (after time-outs).
  task drain(int unsigned cycles);
    repeat (cycles) @(posedge ctl.clk_i);
  endtask

  // One access with every check. Returns the read data and err seen by software. paddr[1:0]
  // select nothing (register specification, "Node register window"): the transfer is made at
  // addr, and the chain access is expected at addr with those bits zero, so no misaligned
  // offset reaches a node through the window.
  task do_access(input int unsigned node, input bit [11:0] addr_in, input bit write,
                 input bit [31:0] wdata, output bit [31:0] rdata, output bit err);
    bit                  [11:0] addr;
    int unsigned                prev_sizes   [];
    int unsigned                post_sizes   [];
    int unsigned                kind;
    int unsigned                s;
    bit                  [31:0] status;
    int unsigned                end_cycle;
    ori_tb_node_access_t        acc;
    ori_tb_node_model           m;
    ori_pkg::chain_t            w;
    ori_tb_chain_obs_t          back         [$ ];
    int unsigned                target;
    int unsigned                delay;
    int unsigned                expect_cycle;
    string                      what;
    addr = addr_in & 12'hFFC;
    what = $sformatf("%s node %0d offset 0x%03h", write ? "write" : "read", node, addr_in);
    kind = kind_of(node, addr);
    cnt_kind[kind]++;
    log_sizes(prev_sizes);
    clear_obs();
    record_all = 1'b1;
    sw.access(node, addr_in, write, wdata, rdata, err, status);
    end_cycle = sw.last_cycle;
    @(posedge ctl.clk_i);
    record_all = 1'b0;
    log_sizes(post_sizes);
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
    // PREADY comes WindowEnd cycles after the ending word reaches the master (register
    // specification, "Latency").
    check(end_cycle == back[0].cycle + delay + WindowEnd, $sformatf(
          "%s: PREADY at the edge of cycle %0d, ending word at the master in %0d",
          what,
          end_cycle,
          back[0].cycle
          ));
    unique case (kind)
      KindNode: begin
        m      = model_of(node, addr);
        target = model_index(node, addr);
        for (int unsigned i = 0; i < 4 * n; i++) begin
          int unsigned want;
          want = prev_sizes[i] + ((i == target) ? 1 : 0);
          check(post_sizes[i] == want, $sformatf(
                "%s: %0d accesses at %s %0d",
                what,
                post_sizes[i] - prev_sizes[i],
                (i % 4 == 0) ? "router" : (i % 4 == 1) ? "NI" : (i % 4 == 2) ? "counter node" :
                    "link log",
                i / 4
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
        check(err == acc.err, $sformatf("%s: PSLVERR %0b, node answered %0b", what, err, acc.err));
        check(status == (acc.err ? NodeErrNode : 32'h0), $sformatf(
              "%s: NODE_ERR 0x%08h, node answered err %0b", what, status, acc.err));
        // A failed read returns zero.
        if (!write) begin
          check(rdata == (acc.err ? 32'h0 : acc.rdata), $sformatf(
                "%s: PRDATA 0x%08h, node answered 0x%08h err %0b", what, rdata, acc.rdata, acc.err
                ));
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
        check(err, $sformatf("%s: no PSLVERR", what));
        check(status == NodeErrNode, $sformatf("%s: NODE_ERR 0x%08h", what, status));
        if (!write) check(rdata == 0, $sformatf("%s: PRDATA 0x%08h", what, rdata));
      end
      default: begin
        check(same_sizes(post_sizes, prev_sizes), $sformatf(
              "%s: a node saw an access for no stop", what));
        check(!w.rsp && w.node == 5'(node) && w.addr == addr && w.data == all_q[0][0].word.data,
              $sformatf("%s: the word on the master's input is not the unanswered request", what));
        check(back[0].cycle == s + n, $sformatf(
              "%s: unanswered request back in cycle %0d, left in %0d", what, back[0].cycle, s));
        check(err, $sformatf("%s: no PSLVERR for the unanswered request", what));
        check(status == NodeErrUnanswered, $sformatf(
              "%s: NODE_ERR 0x%08h for the unanswered request", what, status));
        if (!write) check(rdata == 0, $sformatf("%s: PRDATA 0x%08h", what, rdata));
      end
    endcase
  endtask

  // Busy cycles of one access (register specification, "Latency": counted as the chain
  // master's busy from the request word on its output to the cycle after the ending word
  // returns, or to the end of the time-out), and the transfer's PREADY-low cycles, both exact
  // from one run: busy = the ending word's cycle + 1 - the request word's cycle; a time-out
  // (no ending word) from the PREADY cycle. times_out: the access ends by time-out (the tag
  // flips). rel: a mute node released after the run, so that its stop closes again.
  task measure_busy(input int unsigned node, input bit [11:0] addr, input bit write,
                    input bit [31:0] wdata, input bit times_out, input ori_tb_node_model rel,
                    output int busy, output int waits);
    bit          [31:0] rdata;
    bit          [31:0] st;
    bit                 err;
    int unsigned        s;
    int                 e;
    mgr.idle_min = 0;
    mgr.idle_max = 0;
    busy         = -1;
    waits        = -1;
    clear_obs();
    record_all = 1'b1;
    sw.access_raw(node, addr, write, wdata, rdata, err);
    @(posedge ctl.clk_i);
    record_all = 1'b0;
    if (all_q[0].size() != 1) begin
      fail($sformatf("busy count: %0d request words", all_q[0].size()));
      return;
    end
    s = all_q[0][0].cycle;
    e = -1;
    foreach (all_q[n][i]) begin
      if (e < 0 && all_q[n][i].word.node == all_q[0][0].word.node &&
          all_q[n][i].word.addr == addr && all_q[n][i].word.tag == all_q[0][0].word.tag) begin
        e = int'(all_q[n][i].cycle);
      end
    end
    waits = int'(sw.wait_cycles);
    if (e >= 0 && !times_out) busy = e + 1 - int'(s);
    else busy = int'(sw.last_cycle) - WindowEnd + 1 - int'(s);
    if (times_out) note_timeout();
    clear_node_err(st);
    check(times_out ? (st == NodeErrTimeout) : (err == (st != 0)), $sformatf(
          "busy count: NODE_ERR 0x%08h after PSLVERR %0b", st, err));
    if (rel != null) rel.release_ack();
    drain(4 * n);
  endtask

  task check_busy(string figure, int unsigned node, bit [11:0] addr, bit write, int unsigned want,
                  bit times_out = 1'b0, ori_tb_node_model rel = null);
    int busy;
    int waits;
    measure_busy(node, addr, write, $urandom(), times_out, rel, busy, waits);
    check(busy == int'(want), $sformatf("%s: busy %0d cycles, specification %0d", figure, busy, want
          ));
    check(waits == int'(want) + WindowWaitExtra, $sformatf(
          "%s: %0d PREADY-low cycles, specification %0d", figure, waits, want + WindowWaitExtra));
    $display("RESULT %s %0d cycles target == %0d", figure, busy, want);
    $display("RESULT %s_pready_wait %0d cycles target == %0d", figure, waits,
             want + WindowWaitExtra);
  endtask

  // Reads NODE_ERR and writes it back (write 1 to clear), after an access made without the
  // checks of ori_tb_chain_sw::access; returns what was read.
  task clear_node_err(output bit [31:0] status);
    sw.read_reg(RegNodeErr, status);
    if (status != 0) sw.write_reg(RegNodeErr, status);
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
    mgr.drive_idle();
    repeat (4) @(posedge ctl.clk_i);
    ctl.rst_n <= 1'b1;
    mgr.wait_reset();
    tag_known = 1'b0;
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
      // The link-layer log (0xC00 - 0xFFF): status, an injection register written and read, a
      // counter, an unmapped word, the end of the range, a random word
      do_access(k, 12'hC00, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hD04, 1'b1, $urandom(), rdata, err);
      do_access(k, 12'hD04, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hC44, 1'b0, 32'h0, rdata, err);
      do_access(k, 12'hC10, 1'b0, 32'h0, rdata, err);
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
    int unsigned lk;
    int unsigned zk;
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
    // The link-layer log (a fourth node, offsets 0xC00 - 0xFFF) as the counter node: a stop
    // with one answers after the node (ack one cycle after req), one without answers err.
    lk = n - 1;
    while (!has_link[lk]) lk--;
    zk = n - 1;
    while (has_link[zk]) zk--;
    lnk[lk].lat_min = 1;
    lnk[lk].lat_max = 1;
    check_busy($sformatf("chain_busy_link_n%0d", n), lk, 12'hC04, 1'b0, n + 3);
    check_busy($sformatf("chain_busy_link_absent_n%0d", n), zk, 12'hC00, 1'b0, n + 1);
    check_busy($sformatf("chain_busy_no_stop_n%0d", n), n, RouterBase, 1'b0, n + 1);
  endtask

  // Failures and NODE_ERR (register specification, "Node register window"): an unanswered
  // request answers PSLVERR at once; a mute node holds the access for the whole time-out, then
  // PSLVERR with NODE_ERR.timeout and the late answer, released afterwards, is dropped by the
  // idle master and changes nothing; a write with a byte strobe clear answers PSLVERR with
  // NODE_ERR.strobe and makes no chain access; a good access after each failure reads
  // NODE_ERR zero. NODE_ERR_ADDR names every failed access (ori_tb_chain_sw).
  task step_done_err();
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    int unsigned        k;
    bit          [11:0] a;
    int unsigned        sizes0 [];
    int unsigned        sizes1 [];
    k = n - 1;
    while (!has_router[k]) k--;
    a                    = RouterBase + 12'h01C;
    rtr[k].never_addr[a] = 1'b1;
    do_access(n, RouterBase, 1'b0, 32'h0, rdata, err);
    check(err, "an unanswered request ended without PSLVERR");
    clear_obs();
    record_all = 1'b1;
    sw.access(k, a, 1'b0, 32'h0, rdata, err, status);
    record_all = 1'b0;
    note_timeout();
    check(err && status == NodeErrTimeout && rdata == 0, $sformatf(
          "mute node: PSLVERR %0b NODE_ERR 0x%08h PRDATA 0x%08h", err, status, rdata));
    check(sw.wait_cycles >= timeout, $sformatf(
          "mute node: %0d PREADY-low cycles, the time-out is %0d", sw.wait_cycles, timeout));
    check(all_q[0].size() == 1, $sformatf(
          "mute node: %0d request words during the access", all_q[0].size()));
    // The mute node answers now: its late answer returns to the idle master and is dropped.
    rtr[k].release_ack();
    drain(2 * n + 4);
    sw.read_reg(RegNodeErr, status);
    check(status == 32'h0, $sformatf("NODE_ERR 0x%08h after the late answer", status));
    do_access(0, RouterBase, 1'b0, 32'h0, rdata, err);
    // A write with a byte strobe clear: no request word, no node access.
    for (int unsigned st = 0; st < 15; st++) begin
      log_sizes(sizes0);
      clear_obs();
      record_all = 1'b1;
      mgr.write_strb(window_addr(0, RouterBase + 12'h004), $urandom(), 4'(st), err);
      drain(2 * n + 4);
      record_all = 1'b0;
      log_sizes(sizes1);
      check(err, $sformatf("window write with pstrb %04b: no PSLVERR", 4'(st)));
      check(all_q[0].size() == 0 && same_sizes(sizes0, sizes1), $sformatf(
            "window write with pstrb %04b: a chain access was made", 4'(st)));
      sw.read_reg(RegNodeErr, status);
      check(status == NodeErrStrobe, $sformatf(
            "window write with pstrb %04b: NODE_ERR 0x%08h", 4'(st), status));
      sw.read_reg(RegNodeErrAddr, rdata);
      check(rdata == node_err_addr_value(0, RouterBase + 12'h004, 1'b1), $sformatf(
            "window write with pstrb %04b: NODE_ERR_ADDR 0x%08h", 4'(st), rdata));
      sw.write_reg(RegNodeErr, NodeErrStrobe);
    end
    rtr[k].never_addr.delete(a);
    // A write answers PRDATA zero; a read after it returns the node's data.
    do_access(0, RouterBase + 4, 1'b1, 32'h3, rdata, err);
    do_access(0, RouterBase + 4, 1'b0, 32'h0, rdata, err);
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
      lnk[k].lat_min = 1;
      lnk[k].lat_max = lat_max;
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
    // Once more, the node left mute: its stop stays open.
    begin
      bit [31:0] st;
      clear_obs();
      sw.access_raw(k, a, 1'b0, 32'h0, rdata, err);
      note_timeout();
      clear_node_err(st);
      check(err && st == NodeErrTimeout, $sformatf(
            "mute node, second access: PSLVERR %0b NODE_ERR 0x%08h", err, st));
    end
    check(rtr[k].is_open(), "mute node: the second access did not leave the stop open");
    // The stop is open: an access to another register there returns unanswered at once.
    check_busy($sformatf("chain_busy_open_stop_n%0d", n), k, RouterBase + 12'h008, 1'b0, n + 1);
    clear_obs();
    record_all = 1'b1;
    sw.access(k, RouterBase + 12'h008, 1'b0, 32'h0, rdata, err, status);
    @(posedge ctl.clk_i);
    record_all = 1'b0;
    check(err && status == NodeErrUnanswered, $sformatf(
          "access to an open stop: PSLVERR %0b NODE_ERR 0x%08h", err, status));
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
    sw.read_reg(RegNodeErr, status);
    check(status == 32'h0, $sformatf("NODE_ERR 0x%08h after a late answer", status));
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
      check(err && status == NodeErrTimeout, $sformatf(
            "late answer (d %0d): PSLVERR %0b NODE_ERR 0x%08h for the slow node", d, err, status));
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
        check(!err && rdata == rtr[k].log_q[$].rdata && status == 32'h0, $sformatf(
              "late answer (d %0d): NODE_ERR 0x%08h rdata 0x%08h, node answered 0x%08h",
              d,
              status,
              rdata,
              rtr[k].log_q[$].rdata
              ));
      end else begin
        cnt_forwarded_late++;
        check(rtr[k].log_q.size() == nb + 1, $sformatf(
              "late answer (d %0d): the open stop took a request", d));
        check(
            err && status == NodeErrUnanswered, $sformatf(
            "late answer (d %0d): NODE_ERR 0x%08h for a request the open stop forwarded", d, status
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
  // retry of the same register (the next window transfer, without idle cycles, right after
  // the first one's PREADY). Every read of a returns new data (fresh_addr), so the late response and the retry's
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
      bit                         err1;
      bit                         err2;
      bit                  [31:0] rdata1;
      bit                  [31:0] flags;
      string                      what;
      what                = $sformatf("tag retry (latency %0d)", timeout - n - 4 + d);
      rtr[k].slow_next[a] = timeout - n - 4 + d;
      nb                  = rtr[k].log_q.size();
      clear_obs();
      record_all = 1'b1;
      sw.access_raw(k, a, 1'b0, 32'h0, rdata1, err1);
      sw.access_raw(k, a, 1'b0, 32'h0, rdata, err2);  // the retry
      drain(timeout + 2 * n);
      clear_node_err(flags);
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
      check(
          flags == ((outcome != 0 ? NodeErrTimeout : 32'h0) |
                      (outcome == 3 ? NodeErrUnanswered : 32'h0)),
          $sformatf("%s: NODE_ERR 0x%08h after both accesses (outcome %0d)", what, flags, outcome));
      if (outcome == 0) begin
        check(!err1 && rdata1 == acc1.rdata, $sformatf(
              "%s: in time, PSLVERR %0b PRDATA 0x%08h", what, err1, rdata1));
        check(req2.tag == req1.tag, $sformatf("%s: tag changed after an access in time", what));
      end else begin
        note_timeout();
        check(err1 && rdata1 == 0, $sformatf(
              "%s: late, PSLVERR %0b PRDATA 0x%08h", what, err1, rdata1));
        check(req2.tag != req1.tag, $sformatf("%s: the retry kept the tag of a time-out", what));
      end
      if (outcome == 3) begin
        check(rtr[k].log_q.size() == nb + 1, $sformatf("%s: the open stop took the retry", what));
        check(err2, $sformatf("%s: retry at the open stop without PSLVERR", what));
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
      check(!err2, $sformatf("%s: retry answered PSLVERR", what));
      check(rdata == acc2.rdata, $sformatf(
            "%s: retry PRDATA 0x%08h, retry answered 0x%08h, late response 0x%08h",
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
      check(err && status == NodeErrTimeout, $sformatf(
            "hold: PSLVERR %0b NODE_ERR 0x%08h for the waiting node", err, status));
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

  // Reset with an access open at a stop, and with a word on its way along the chain. The
  // window transfer of the open access is abandoned with the reset (the APB manager is reset
  // with the block).
  task step_reset();
    int unsigned        k;
    bit          [11:0] a;
    bit          [31:0] status;
    bit          [31:0] rdata;
    bit                 err;
    process             p;
    k = n - 2;
    while (!has_router[k]) k--;
    a                    = RouterBase + 12'h014;
    rtr[k].never_addr[a] = 1'b1;
    fork
      begin
        bit [31:0] d;
        bit        e;
        p = process::self();
        sw.access_raw(k, a, 1'b0, 32'h0, d, e);
      end
    join_none
    drain(n + 8);
    check(rtr[k].is_open(), "reset: the mute access is not open");
    p.kill();
    reset_dut();
    rtr[k].never_addr.delete(a);
    sw.read_reg(RegNodeErr, status);
    check(status == 32'h0, $sformatf("NODE_ERR 0x%08h after reset with an access open", status));
    do_access(k, a, 1'b0, 32'h0, rdata, err);
    // A word in the middle of the chain
    fork
      begin
        bit [31:0] d;
        bit        e;
        p = process::self();
        sw.access_raw(n, RouterBase, 1'b0, 32'h0, d, e);
      end
    join_none
    drain(n / 2 + 3);
    p.kill();
    reset_dut();
    clear_obs();
    record_all = 1'b1;
    drain(2 * n + 4);
    record_all = 1'b0;
    for (int unsigned l = 0; l <= n; l++) begin
      check(all_q[l].size() == 0, $sformatf("reset: a word on link %0d after reset", l));
    end
    sw.read_reg(RegNodeErr, status);
    check(status == 32'h0, $sformatf("NODE_ERR 0x%08h after reset with a word in flight", status));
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
    ori_tb_link_node   l;
    r = rtr[k];
    m = ni[k];
    c = cnt[k];
    l = lnk[k];
    fork
      r.run();
      m.run();
      c.run();
      l.run();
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
    sw.read_reg(RegNodeErr, status);
    check(status == 32'h0, $sformatf("NODE_ERR 0x%08h after reset", status));
    step_every_stop();
    step_busy_counts();
    step_done_err();
    step_random(60, 0, 1);  // back to back: no idle cycles between the transfers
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
