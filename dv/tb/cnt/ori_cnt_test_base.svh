// ori_cnt_test_base: driver, monitor and register checks shared by the counter-node tests.
// A driver process sets the node's inputs after every clock edge from the test's knobs (enable,
// freeze, a clear pulse, random events at a rate, exact MI completions); a monitor process
// steps the model with the values the node samples at the same edge. check_all() reads every
// word of 0x800 - 0x8AC through the node port and compares it with the model.
class ori_cnt_test_base;
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam int unsigned NumClasses = ori_pkg::NumClasses;
  localparam int unsigned AckLimit = 16;  // cycles an access may take before it is an error

  virtual ori_cnt_if vif;
  ori_cnt_model      m;
  int unsigned       errors;
  int unsigned       checks;
  string             name;

  // Knobs of the driver.
  bit                en;
  bit                frz;
  bit                clear_pend;  // one clear pulse in the next cycle
  int unsigned       pct;  // percent of cycles with each event, 0: no events
  bit                ports_only;  // random events only on the router ports
  int                lat_fixed;  // MI latency of every completion, -1: random
  int unsigned       mi_left;  // exact MI completions (read and write) still to drive
  bit                stat_req;
  bit                stat_ack;
  bit                stat_fenced;
  int unsigned       fence_pulses;  // ni_fence_clear_o pulses seen

  function new(string name, virtual ori_cnt_if vif, ori_cnt_model m);
    this.name = name;
    this.vif  = vif;
    this.m    = m;
    en        = 1'b1;
    lat_fixed = -1;
  endfunction

  function void fail(string msg);
    errors++;
    $error("%s: %s", name, msg);
  endfunction

  // Random events this cycle, each at pct percent.
  function bit ev();
    return pct != 0 && ($urandom_range(99) < pct);
  endfunction

  task automatic drive();
    ori_pkg::cnt_ctrl_t                 c;
    ori_pkg::port_perf_t [NumPorts-1:0] rp;
    ori_pkg::ni_perf_t                  np;
    ori_pkg::mi_perf_t                  mp;
    ori_pkg::ni_stat_t                  ns;
    forever begin
      @(posedge vif.clk_i);
      c.enable   = en;
      c.freeze   = frz;
      c.clear    = clear_pend;
      clear_pend = 1'b0;
      rp         = '0;
      np         = '0;
      mp         = '0;
      for (int p = 0; p < NumPorts; p++) begin
        rp[p].busy  = ev();
        rp[p].flit  = ev();
        rp[p].stall = ev();
      end
      if (!ports_only) begin
        for (int k = 0; k < NumClasses; k++) begin
          np.inj[k] = ev();
          np.ej[k]  = ev();
        end
        mp.rd_done = ev();
        mp.wr_done = ev();
      end
      if (mi_left != 0) begin
        mp.rd_done = 1'b1;
        mp.wr_done = 1'b1;
        mi_left--;
      end
      mp.rd_lat      = (lat_fixed >= 0) ? ori_pkg::LatW'(lat_fixed) : ori_pkg::LatW'($urandom);
      mp.wr_lat      = (lat_fixed >= 0) ? ori_pkg::LatW'(lat_fixed) : ori_pkg::LatW'($urandom);
      ns.quiesce_req = stat_req;
      ns.quiesce_ack = stat_ack;
      ns.fenced      = stat_fenced;
      ns.fenced_rsp  = !ports_only && ev();
      vif.cnt_ctrl  <= c;
      vif.rtr_perf  <= rp;
      vif.rtr_gated <= ev();
      vif.ni_perf   <= np;
      vif.mi_perf   <= mp;
      vif.ni_stat   <= ns;
    end
  endtask

  task automatic monitor();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_n) begin
        m.step(vif.cnt_ctrl, vif.rtr_perf, vif.rtr_gated, vif.ni_perf, vif.mi_perf, vif.ni_stat);
        if (vif.ni_fence_clear === 1'b1) fence_pulses++;
      end
    end
  endtask

  // Start driver and monitor before reset is released.
  task start();
    fork
      drive();
      monitor();
    join_none
  endtask

  task cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_i);
  endtask

  // Stop the events and wait until every registered event has reached its counter.
  task quiet();
    pct     = 0;
    mi_left = 0;
    cycles(6);
  endtask

  // One node register access; err and rdata of the node's answer.
  task automatic access (bit write, int unsigned off, bit [31:0] wdata, output bit [31:0] rdata,
                         output bit err);
    ori_pkg::node_req_t q;
    int unsigned        n;
    q.req   = 1'b1;
    q.write = write;
    q.addr  = ori_pkg::NodeAddrW'(off);
    q.wdata = wdata;
    @(posedge vif.clk_i);
    vif.node_req <= q;
    @(posedge vif.clk_i);
    q.req = 1'b0;
    vif.node_req <= q;  // fields held until the answer, as the stop holds them
    n = 0;
    while (vif.node_rsp.ack !== 1'b1) begin
      if (++n > AckLimit) begin
        fail($sformatf(
             "no answer to %s 0x%03h within %0d cycles", write ? "write" : "read", off, AckLimit));
        rdata = '0;
        err   = 1'b1;
        vif.node_req <= '0;
        return;
      end
      @(posedge vif.clk_i);
    end
    rdata = vif.node_rsp.rdata;
    err   = vif.node_rsp.err;
    vif.node_req <= '0;
  endtask

  task automatic check_read(int unsigned off, string tag);
    bit [31:0] got;
    bit [31:0] exp;
    bit        got_err;
    bit        exp_err;
    access (1'b0, off, '0, got, got_err);
    m.read(off, exp, exp_err);
    checks++;
    if (got_err !== exp_err || (!exp_err && got !== exp)) begin
      fail($sformatf(
           "%s: read 0x%03h gives 0x%08h err %0b, the specification 0x%08h err %0b",
           tag,
           off,
           got,
           got_err,
           exp,
           exp_err
           ));
    end
  endtask

  // quiet(), then check_all() with a tag made before the events stopped.
  task automatic check_all_after_quiet(string tag);
    quiet();
    check_all(tag);
  endtask

  // Every mapped word of the node (and the words between them).
  task automatic check_all(string tag);
    for (int unsigned off = 'h800; off <= 'h8AC; off += 4) check_read(off, tag);
  endtask

  // Values that prove a check saw something: the model's count of a port-0-.. word.
  function longint unsigned total_events();
    longint unsigned t = m.gated;
    foreach (m.port_cnt[p, k]) if (m.port_en[p]) t += m.port_cnt[p][k];
    return t;
  endfunction

  virtual task run();
  endtask

endclass
