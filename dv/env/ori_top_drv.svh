// ori_top_drv: the environment's way to the fabric's C driver (sw/) over DPI, stepped way
// (ori_drv_dpi_pkg::ori_drv_run): every register access the driver makes is one APB transfer
// of the APB agent. One command at a time: a semaphore serializes the tests, the interrupt
// agent and the injection sequence (a command and the reading of its records stay under it).
// Each task is one driver function (driver document):
//   node_read / node_write      ori_noc_node_read / _write (status-chain access)
//   irq_enable                  ori_noc_irq_enable
//   service                     ori_noc_irq_service without counters: IRQ_STATUS, ERR_GROUP,
//                               ERR_STATUS and the capture of each flagged node, the bits read
//                               written back (write-1-to-clear), IRQ_STATUS again (flags:
//                               OriDrvLog*, e.g. every node with OriDrvLogAllNodes); the
//                               ERR_STATUS reads, ERR_GROUP and walks of the last call are
//                               kept in last_nodes_read, last_group and last_passes
//   err_group                   ori_noc_err_group (ERR_GROUP)
//   inj_arm, inj_ctrl,          ori_noc_inject_arm (masks, VC, every), ori_noc_inject_ctrl,
//   inj_disarm                  ori_noc_inject_disarm: router output port 0..4 or NI
//                               injection port 5
//   err_count, ni_evt_count     ori_noc_err_count, ori_noc_ni_evt_count
//   err_counts                  ori_noc_errlog_read with the counters and without a clear:
//                               every error counter of one node, one window read each and one
//                               NODE_ERR check for the node
//   route_parity_inject         ori_noc_inject_route_parity
//   route_entry_restore         the entry of the driver's last bring-up written back
//   timeout_set                 ori_noc_timeout_set: TIMEOUT_LIMIT, TIMEOUT_PRESCALE and
//                               SI_TIMEOUT_LIMIT, each read back
//   link_inj_arm, link_inj_ctrl, the link-layer log's injection registers and counters by
//   link_inj_disarm, link_counts  the driver's node access (ori_noc_node_read / _write), in
//                               the order of ori_noc_link_inject_arm
// timeout_setup writes TIMEOUT_PRESCALE and TIMEOUT_LIMIT only, with the APB agent directly,
// and leaves SI_TIMEOUT_LIMIT as it is (its reset value, 512 ticks, unless a test set it).
class ori_top_drv;

  ori_top_apb_port         port;
  std::semaphore           lock;
  int unsigned             calls;
  int unsigned             errors;
  int unsigned             num_routers;
  int unsigned             last_nodes_read;
  int unsigned             last_group;
  int unsigned             last_passes;
  // Mask registers as last written, per {router, port} (reset value 0): only changed words
  // are written again.
  bit              [ 31:0] hdr_mask_q[bit   [15:0]];
  bit              [127:0] pl_mask_q[bit    [15:0]];

  // Global registers written directly (see the header; register document)
  localparam int TimeoutLimit = 'h018;
  localparam int TimeoutPrescale = 'h01C;

  function new(ori_top_apb_port port, int unsigned num_routers);
    this.port        = port;
    this.num_routers = num_routers;
    lock             = new(1);
    calls            = 0;
    errors           = 0;
  endfunction

  function void fail(string msg);
    $error("driver: %s", msg);
    errors++;
  endfunction

  // One driver command, serialized.
  task call(input ori_drv_cmd_e cmd, input int a0, input int a1, input int a2, input int a3,
            input int a4, input int a5, output int rc, output int outs[4]);
    lock.get(1);
    run(cmd, a0, a1, a2, a3, a4, a5, rc, outs);
    lock.put(1);
  endtask

  // A command while the caller holds the lock.
  task run(input ori_drv_cmd_e cmd, input int a0, input int a1, input int a2, input int a3,
           input int a4, input int a5, output int rc, output int outs[4]);
    int args[6];
    args = '{a0, a1, a2, a3, a4, a5};
    ori_drv_run(port, cmd, args, outs, rc);
    calls++;
  endtask

  function void check(int rc, string what);
    if (rc != 0) fail($sformatf("%s: %s (%0d)", what, ori_drv_strerror(rc), rc));
  endfunction

  task node_read(input int node, input int offset, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdNodeRead, node, offset, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("node %0d read 0x%03h", node, offset));
  endtask

  // A node access whose error is the caller's to judge: rc as the driver returns it.
  task node_access(input bit write, input int node, input int offset, input int wdata,
                   output int rdata, output int rc);
    int outs[4];
    call(write ? OriDrvCmdNodeWrite : OriDrvCmdNodeRead, node, offset, wdata, 0, 0, 0, rc, outs);
    rdata = outs[0];
  endtask

  task node_write(input int node, input int offset, input int value);
    int rc;
    int outs[4];
    call(OriDrvCmdNodeWrite, node, offset, value, 0, 0, 0, rc, outs);
    check(rc, $sformatf("node %0d write 0x%03h", node, offset));
  endtask

  task err_group(output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdErrGroup, 0, 0, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, "err_group");
  endtask

  task irq_enable(input bit error, input bit timeout);
    int rc;
    int outs[4];
    call(OriDrvCmdIrqEnable, int'({timeout, error}), 0, 0, 0, 0, 0, rc, outs);
    check(rc, "irq_enable");
  endtask

  // MI timeout: limit in ticks, a tick every prescale + 1 NoC cycles (see the header).
  task timeout_setup(input int unsigned limit, input int unsigned prescale);
    lock.get(1);
    port.write(TimeoutPrescale, int'(prescale));
    port.write(TimeoutLimit, int'(limit));
    lock.put(1);
  endtask

  // Every timeout limit through the driver: the MI's limit and the SI's, in ticks of one
  // tick every prescale + 1 NoC cycles (0: that timeout off).
  task timeout_set(input int unsigned mi_limit, input int unsigned prescale,
                   input int unsigned si_limit);
    int rc;
    int outs[4];
    call(OriDrvCmdTimeoutSet, int'(mi_limit), int'(prescale), int'(si_limit), 0, 0, 0, rc, outs);
    check(rc, $sformatf("timeout_set %0d %0d %0d", mi_limit, prescale, si_limit));
  endtask

  // Interrupt service: the records of every node that flags an error or a timeout, each
  // capture cleared after it was read; irq_status is IRQ_STATUS at entry.
  task service(output ori_top_err_rec recs[$], output int irq_status, input int unsigned cycle,
               input int flags = 0);
    int             rc;
    int             outs[4];
    ori_top_err_rec rec;
    recs.delete();
    lock.get(1);
    run(OriDrvCmdIrqService, flags, 0, 0, 0, 0, 0, rc, outs);
    check(rc, "irq_service");
    irq_status      = outs[1];
    last_nodes_read = outs[3];
    last_group      = ori_drv_out(5);
    last_passes     = ori_drv_out(6);
    if (outs[2] != 0) fail($sformatf("irq_service left %0d nodes pending", outs[2]));
    for (int i = 0; i < ori_drv_num_recs(); i++) begin
      rec          = new();
      rec.router   = ori_drv_rec(i, OriDrvRecNode);
      rec.status   = ori_drv_rec(i, OriDrvRecStatus);
      rec.kind     = ori_drv_rec(i, OriDrvRecKind);
      rec.port     = ori_drv_rec(i, OriDrvRecPort);
      rec.vc       = ori_drv_rec(i, OriDrvRecVc);
      rec.syndrome = ori_drv_rec(i, OriDrvRecSyndrome);
      rec.src      = ori_drv_rec(i, OriDrvRecSrc);
      rec.dst      = ori_drv_rec(i, OriDrvRecDst);
      rec.ni       = 8'(ori_drv_rec(i, OriDrvRecNiEvt));
      rec.has_link = ori_drv_rec(i, OriDrvRecHasLink) != 0;
      rec.link_status = 32'(ori_drv_rec(i, OriDrvRecLinkStatus));
      rec.cycle    = cycle;
      recs.push_back(rec);
    end
    lock.put(1);
  endtask

  // Arm an injection at router output port (0..4) or NI injection port (5).
  task inj_arm(input int unsigned router, input int unsigned port, input int unsigned vc,
               input bit every, input bit [31:0] hdr_mask, input bit [127:0] pl_mask);
    int rc;
    int outs[4];
    lock.get(1);
    ori_drv_set_inj_masks(int'(hdr_mask), int'(pl_mask[31:0]), int'(pl_mask[63:32]),
                          int'(pl_mask[95:64]), int'(pl_mask[127:96]));
    run(OriDrvCmdInjectArm, router, port, vc, every, 0, 0, rc, outs);
    lock.put(1);
    check(rc, $sformatf("inject_arm router %0d port %0d", router, port));
  endtask

  task inj_ctrl(input int unsigned router, input int unsigned port, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdInjectCtrl, router, port, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("inject_ctrl router %0d port %0d", router, port));
  endtask

  task inj_disarm(input int unsigned router, input int unsigned port);
    int rc;
    int outs[4];
    call(OriDrvCmdInjectDisarm, router, port, 0, 0, 0, 0, rc, outs);
    check(rc, $sformatf("inject_disarm router %0d port %0d", router, port));
  endtask

  task err_count(input int unsigned router, input int unsigned port, input int unsigned kind,
                 output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdErrCount, router, port, kind, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("err_count router %0d port %0d kind %0d", router, port, kind));
  endtask

  // Every error counter of a node (cnt[port][kind], kind = err_type_e - 1); nothing cleared.
  task err_counts(input int unsigned router, output int cnt[6][6]);
    int rc;
    int outs[4];
    lock.get(1);
    run(OriDrvCmdErrlogRead, router, OriDrvLogCounters | OriDrvLogNoClear, 0, 0, 0, 0, rc, outs);
    for (int p = 0; p < 6; p++) begin
      for (int k = 0; k < 6; k++) cnt[p][k] = ori_drv_rec(0, OriDrvRecCnt + 6 * p + k);
    end
    if (rc == 0 && ori_drv_rec(0, OriDrvRecHasCounts) != 1) begin
      fail($sformatf("errlog_read router %0d: no counters in the record", router));
    end
    lock.put(1);
    check(rc, $sformatf("errlog_read router %0d (counters, no clear)", router));
  endtask

  task ni_evt_count(input int unsigned router, input int unsigned k, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdNiEvtCount, router, k, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("ni_evt_count router %0d event %0d", router, k));
  endtask

  // ------------------------------------------------------------------------------------------
  // Link-layer log (reliability specification, "Link-layer log"), through the driver's node
  // access (ori_noc_node_read / _write): offsets and fields of the specification.
  // ------------------------------------------------------------------------------------------
  localparam int LinkStatus = 'hC00;
  localparam int LinkFailed = 'hC04;
  localparam int LinkCap = 'hC08;
  localparam int LinkClear = 'hC0C;
  localparam int LinkCntBase = 'hC40;
  localparam int LinkInjBase = 'hD00;

  // Arm the control-wire injection of log port `port` of `router` as the driver document
  // gives it: LINK_INJ_CTRL 0, both masks, the masks read back, then LINK_INJ_CTRL with each
  // side's arm and every bit (fwd_mode, bwd_mode: 0 off, 1 once, 2 every).
  task link_inj_arm(input int unsigned router, input int unsigned port, input int unsigned fwd_mode,
                    input bit [31:0] fwd_mask, input int unsigned bwd_mode,
                    input bit [31:0] bwd_mask);
    int base;
    int v;
    int ctrl;
    base = LinkInjBase + 16 * int'(port);
    node_write(router, base, 0);
    node_write(router, base + 4, int'(fwd_mask));
    node_write(router, base + 8, int'(bwd_mask));
    node_read(router, base + 4, v);
    if (32'(v) != fwd_mask) fail($sformatf("LINK_INJ_FWD router %0d port %0d reads 0x%0h", router,
                                           port, v));
    node_read(router, base + 8, v);
    if (32'(v) != bwd_mask) fail($sformatf("LINK_INJ_BWD router %0d port %0d reads 0x%0h", router,
                                           port, v));
    ctrl = (fwd_mode != 0 ? 1 : 0) | (fwd_mode == 2 ? 2 : 0) | (bwd_mode != 0 ? 4 : 0) |
        (bwd_mode == 2 ? 8 : 0);
    node_write(router, base, ctrl);
  endtask

  task link_inj_ctrl(input int unsigned router, input int unsigned port, output int value);
    node_read(router, LinkInjBase + 16 * int'(port), value);
  endtask

  task link_inj_disarm(input int unsigned router, input int unsigned port);
    node_write(router, LinkInjBase + 16 * int'(port), 0);
  endtask

  // Every link counter of a node: cnt[log port][k], k = 0 control, 1 sequence, 2 header,
  // 3 payload, 4 backward word, 5 retries, 6 replayed flits.
  task link_counts(input int unsigned router, input bit [5:0] ports, output int cnt[6][7]);
    for (int p = 0; p < 6; p++) begin
      for (int k = 0; k < 7; k++) begin
        cnt[p][k] = 0;
        if (ports[p]) node_read(router, LinkCntBase + 32 * p + 4 * k, cnt[p][k]);
      end
    end
  endtask

  task route_parity_inject(input int router, input int dst, input int phase, output int rc);
    int outs[4];
    call(OriDrvCmdInjectRouteParity, router, dst, phase, 0, 0, 0, rc, outs);
  endtask

  task route_entry_restore(input int router, input int dst, input int phase);
    node_write(router, 'h400 + 4 * (2 * dst + phase), ori_drv_table_entry(router, dst, phase));
  endtask

endclass
