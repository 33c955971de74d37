// ori_router_env: environment of the router bench: one link driver per input port (depth
// Cfg.vc_depth, the router's input buffers), one link receiver per output port (depth
// Cfg.ni_depth on Local, Cfg.vc_depth elsewhere, as the router's credit counters start),
// the scoreboard, an error-event monitor and the node register port.
//   start()                     fork the agents
//   reset_dut(n)                reset asserted for n cycles (under traffic or not); every
//                               agent and the scoreboard restart with fresh state
//   drain(timeout, where)       wait until nothing is queued or expected and every credit is
//                               back, then check quiescence (credits conserved, events)
//   node_access(...)            one node register access; checks the one-cycle ack
//   route(in, dst)              expected output port from the reference model (-1: drop)
class ori_router_env;
  ori_tb_flit_pkg::tb_cfg_t                         c;
  int unsigned                                      cfg_idx;
  int unsigned                                      router;
  logic                     [ori_pkg::NumPorts-1:0] port_en;
  virtual ori_router_ctl_if                         ctl;
  virtual ori_link_if                               in_vif       [ori_pkg::NumPorts];
  virtual ori_link_if                               out_vif      [ori_pkg::NumPorts];
  ori_link_driver                                   drv          [ori_pkg::NumPorts];
  ori_link_receiver                                 rcv          [ori_pkg::NumPorts];
  ori_router_sb                                     sb;
  ori_router_in_cb                                  in_cb;
  ori_router_out_cb                                 out_cb;
  int                                               errors;
  bit                                               event_mon_on;

  function new(int unsigned cfg_index, int unsigned router_id, logic [ori_pkg::NumPorts-1:0] ports,
               virtual ori_router_ctl_if ctl_vif, virtual ori_link_if in_vifs[ori_pkg::NumPorts],
               virtual ori_link_if out_vifs[ori_pkg::NumPorts]);
    this.cfg_idx      = cfg_index;
    this.router       = router_id;
    this.c            = ori_tb_flit_pkg::tb_cfg(cfg_index);
    this.port_en      = ports;
    this.ctl          = ctl_vif;
    this.errors       = 0;
    this.event_mon_on = 1'b1;
    sb                = new(cfg_index, router_id);
    in_cb             = new(sb);
    out_cb            = new(sb);
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      in_vif[p]  = in_vifs[p];
      out_vif[p] = out_vifs[p];
      drv[p]     = new(in_vifs[p], p, c.vc_depth);
      rcv[p]     = new(out_vifs[p], p, (p == int'(ori_pkg::PortLocal)) ? c.ni_depth : c.vc_depth);
      drv[p].add_cb(in_cb);
      rcv[p].add_cb(out_cb);
    end
  endfunction

  function void fail(string msg);
    $error("env: %s", msg);
    errors++;
  endfunction

  function int route(int unsigned in_port, int unsigned dst);
    return
        ori_model_dpi_pkg::ori_model_route(int'(cfg_idx), int'(router), int'(in_port), int'(dst));
  endfunction

  task start();
    ctl.node_req <= '0;
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      automatic int q = p;
      fork
        drv[q].run();
        rcv[q].run();
      join_none
    end
    fork
      event_mon();
    join_none
  endtask

  // Every event on the router's event outputs goes to the scoreboard; outputs of an absent
  // port must stay zero.
  task event_mon();
    forever begin
      @(posedge ctl.clk_i);
      if (ctl.rst_n === 1'b1 && event_mon_on) begin
        for (int p = 0; p < ori_pkg::NumPorts; p++) begin
          if ($isunknown(ctl.hdr_err[p].kind) || $isunknown(ctl.pl_err[p].kind)) begin
            fail($sformatf("cycle %0d: unknown event kind on port %0d", ctl.cycle, p));
          end else begin
            if (ctl.hdr_err[p].kind != ori_pkg::ErrNone) sb.observe_event(p, 1'b0, ctl.hdr_err[p]);
            if (ctl.pl_err[p].kind != ori_pkg::ErrNone) sb.observe_event(p, 1'b1, ctl.pl_err[p]);
          end
        end
      end
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk_i);
  endtask

  task reset_dut(int n);
    @(posedge ctl.clk_i);
    ctl.rst_n    <= 1'b0;
    ctl.node_req <= '0;
    repeat (n) @(posedge ctl.clk_i);
    sb.clear();
    ctl.rst_n <= 1'b1;
    @(posedge ctl.clk_i);
  endtask

  function bit quiet();
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!drv[p].idle() || !drv[p].credits_full() || !rcv[p].credits_returned()) return 1'b0;
    end
    return sb.pending_flits() == 0;
  endfunction

  task drain(int timeout, string where);
    int quiet_cycles;
    int waited;
    quiet_cycles = 0;
    waited       = 0;
    while (quiet_cycles < 16 && waited < timeout) begin
      @(posedge ctl.clk_i);
      waited++;
      quiet_cycles = quiet() ? quiet_cycles + 1 : 0;
    end
    if (quiet_cycles < 16) begin
      fail($sformatf(
           "%s: not quiescent after %0d cycles: %0d flits expected",
           where,
           timeout,
           sb.pending_flits()
           ));
    end
    for (int p = 0; p < ori_pkg::NumPorts; p++) begin
      if (!drv[p].idle())
        fail($sformatf("%s: input %0d still has %0d flits queued", where, p, drv[p].queued()));
      if (!drv[p].credits_full()) begin
        fail($sformatf(
             "%s: input %0d credits %0d %0d %0d of %0d (credits not conserved)",
             where,
             p,
             drv[p].credits[0],
             drv[p].credits[1],
             drv[p].credits[2],
             c.vc_depth
             ));
      end
      if (!rcv[p].credits_returned()) begin
        fail($sformatf(
             "%s: output %0d received %0d flits, returned %0d credits",
             where,
             p,
             rcv[p].received_flits,
             rcv[p].returned_credits
             ));
      end
    end
    sb.check_done(where);
  endtask

  // One node register access. req is driven for one cycle; ack must come in the next cycle.
  task node_access(bit write, int unsigned addr, int unsigned wdata, output int unsigned rdata,
                   output bit err);
    int waited;
    @(posedge ctl.clk_i);
    ctl.node_req.req   <= 1'b1;
    ctl.node_req.write <= write;
    ctl.node_req.addr  <= ori_pkg::NodeAddrW'(addr);
    ctl.node_req.wdata <= wdata;
    @(posedge ctl.clk_i);
    ctl.node_req.req <= 1'b0;
    waited = 0;
    // The request is visible in the cycle after the first edge; the ack one cycle later.
    @(posedge ctl.clk_i);
    while (ctl.node_rsp.ack !== 1'b1 && waited < 20) begin
      @(posedge ctl.clk_i);
      waited++;
    end
    if (waited != 0) begin
      fail($sformatf("node access %h: ack %0d cycles late", addr, waited));
    end
    rdata = ctl.node_rsp.rdata;
    err   = ctl.node_rsp.err;
    @(posedge ctl.clk_i);
    if (ctl.node_rsp.ack !== 1'b0) fail($sformatf("node access %h: ack longer than a cycle", addr));
  endtask

endclass
