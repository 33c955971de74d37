// ori_e2e_fence_test: a subordinate that never answers, end to end (AXI subordinate interface
// specification, "Subordinate time-out and fence"; AXI network interface specification,
// "Epoch": the SI's limit below the MI's). A checked phase first; then, with a tick every 4
// cycles, the MI limit at 400 ticks and the SI's subordinate limit at 200: the first AXI4
// subordinate takes a read of the first AXI4 manager and never answers it: the SI answers it
// SLVERR (len + 1 beats, RLAST on the last) between 199 and 260 tick periods after its address
// handshake at the manager, with one sub_timeout event at that SI and no timeout event at the
// MI; a write and four more requests of that manager to it, while fenced, are answered SLVERR
// within 500 cycles each (the muted write address is never taken); the endpoint is reset (the
// subordinate agent and its AXI checker) and its fence cleared through fence_clear_i; then a
// checked phase of all managers to all subordinates (that one included) with no further
// sub_timeout or timeout event.
class ori_e2e_fence_test extends ori_e2e_test;

  localparam int unsigned Period = 4;
  localparam int unsigned MiLimit = 400;
  localparam int unsigned SiLimit = 200;

  function new(ori_pkg::cfg_t noc_cfg, int unsigned noc_cfg_idx, virtual ori_e2e_ctl_if ctl_vif);
    super.new(noc_cfg, noc_cfg_idx, ctl_vif);
  endfunction

  function ori_axi_item req(int m, int si, bit is_write, int k);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = MaxIdW'(6);
    it.len      = 8'd3;
    it.size     = 3'(max_size());
    it.burst    = ori_pkg::AxiBurstIncr;
    it.addr     = region_base(sub_router[si]) + (64'(m) << 21) + (64'd5 << 19) + (64'(k) << 8);
    if (it.is_write) mgrs[m].fill_beats(it, 1'b0);
    return it;
  endfunction

  task wait_item(ori_axi_item it, int unsigned max_cycles);
    int unsigned waited;
    waited = 0;
    while (!it.done && waited < max_cycles) begin
      @(posedge clk_vif.clk_i);
      waited++;
    end
  endtask

  function void expect_slverr(ori_axi_item it, string what);
    if (!it.done) begin
      sb.fail($sformatf("fence: %s %s never answered", what, it.sprint()));
      return;
    end
    if (it.resp.size() != (it.is_write ? 1 : it.beats())) begin
      sb.fail($sformatf("fence: %s %s: %0d responses", what, it.sprint(), it.resp.size()));
    end
    foreach (it.resp[k]) begin
      if (it.resp[k] != ori_pkg::AxiRespSlverr) begin
        sb.fail(
            $sformatf(
            "fence: %s %s beat %0d answered %0d, expected SLVERR", what, it.sprint(), k, it.resp[k]
            ));
      end
    end
  endfunction

  virtual task run(string test_mode);
    ori_axi_item it;
    int          m;
    int          si;
    int unsigned e_mi;
    int unsigned e_si;
    int unsigned to0;
    int unsigned st0;
    int          dt;
    while (!clk_vif.rst_ni) @(posedge clk_vif.clk_i);
    repeat (5) @(posedge clk_vif.clk_i);
    run_phase(0, 30, 0);
    m  = -1;
    si = -1;
    foreach (mgrs[i]) if (m < 0 && !mgr_lite[i]) m = i;
    foreach (subs[i]) if (si < 0 && !sub_lite[i]) si = i;
    if (m < 0 || si < 0) begin
      sb.fail("fence: no AXI4 manager or no AXI4 subordinate in the configuration");
      return;
    end
    e_mi                  = mgr_ep[m];
    e_si                  = sub_ep[si];
    ctl.prescale          = Period - 1;
    ctl.timeout_limit     = ori_pkg::TimeoutW'(MiLimit);
    ctl.sub_timeout_limit = ori_pkg::TimeoutW'(SiLimit);
    to0                   = ctl.n_timeout[e_mi];
    st0                   = ctl.n_sub_timeout[e_si];
    // The hang: a read and a write taken and never answered.
    for (int dir = 0; dir < 2; dir++) begin
      it                     = req(m, si, dir == 1, dir);
      subs[si].mute[it.addr] = 1'b1;
      mgrs[m].send(it);
      wait_item(it, 20000);
      expect_slverr(it, "hung");
      if (it.done) begin
        dt = int'(it.t_first) - int'(it.t_addr);
        $display("fence: %s answered %0d cycles after its address handshake (SI limit %0d x %0d)",
                 it.sprint(), dt, SiLimit, Period);
        // The first request starts the timer; the second is answered by the fence at once.
        if (dir == 0 && (dt < int'((SiLimit - 1) * Period) || dt > int'(260 * Period))) begin
          sb.fail($sformatf(
                  "fence: answered after %0d cycles, window %0d .. %0d",
                  dt,
                  (SiLimit - 1) * Period,
                  260 * Period
                  ));
        end
      end
    end
    if (subs[si].n_muted != 1) begin
      sb.fail($sformatf(
              "fence: the subordinate took %0d hung requests, 1 expected", subs[si].n_muted));
    end
    // While fenced.
    for (int k = 0; k < 4; k++) begin
      it = req(m, si, k[0], 4 + k);
      mgrs[m].send(it);
      wait_item(it, 500);
      expect_slverr(it, "fenced");
    end
    if (ctl.n_sub_timeout[e_si] - st0 != 1 || ctl.n_timeout[e_mi] != to0) begin
      sb.fail($sformatf(
              "fence: %0d sub_timeout events at the SI, %0d timeout at the MI; 1, 0",
              ctl.n_sub_timeout[e_si] - st0,
              ctl.n_timeout[e_mi] - to0
              ));
    end
    // Endpoint reset, fence clear.
    ctl.ep_rst_n[e_si] = 1'b0;
    subs[si].clear();
    subs[si].mute.delete();
    repeat (20) @(posedge clk_vif.clk_i);
    ctl.ep_rst_n[e_si] = 1'b1;
    @(posedge clk_vif.clk_i);
    ctl.fence_clear[e_si] = 1'b1;
    @(posedge clk_vif.clk_i);
    ctl.fence_clear[e_si] = 1'b0;
    repeat (20) @(posedge clk_vif.clk_i);
    ctl.prescale          = 63;
    ctl.timeout_limit     = ori_pkg::TimeoutW'(1000);
    ctl.sub_timeout_limit = ori_pkg::TimeoutW'(512);
    st0                   = ctl.total(ctl.n_sub_timeout);
    to0                   = ctl.total(ctl.n_timeout);
    run_phase(1, 40, 1);
    if (ctl.total(ctl.n_sub_timeout) != st0 || ctl.total(ctl.n_timeout) != to0) begin
      sb.fail("fence: sub_timeout or timeout events in the phase after the fence was cleared");
    end
  endtask

endclass
