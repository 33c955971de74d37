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
//   link_inj_arm, link_inj_ctrl, ori_noc_link_inject_arm (per side a mode, OriDrvLinkInj*,
//   link_inj_disarm,            and a codeword mask, e.g. from link_mask), _ctrl, _disarm,
//   link_inj_wait               _wait_fired: log port 0..4 router port, 5 NI flit port
//   link_mask                   ori_noc_link_field_mask (no register access)
//   link_log_read               ori_noc_link_log_read into a record (flags OriDrvLog*)
//   link_port_counts            ori_noc_link_port_counts: the seven counters and failed bit
//   link_failed, link_status    LINK_FAILED, LINK_STATUS (nothing cleared)
// service also fills each record's link fields and keeps the link accounting of the last
// call in last_link_recs, last_link_captures and last_link_failed.
//   link_counts                 link_port_counts of every present log port of a node
//   node_access                 a node read or write whose result code the caller judges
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
  int unsigned             last_link_recs;
  int unsigned             last_link_captures;
  int unsigned             last_link_failed;
  // Mask registers as last written, per {router, port} (reset value 0): only changed words
  // are written again.
  bit              [ 31:0] hdr_mask_q[bit      [15:0]];
  bit              [127:0] pl_mask_q[bit       [15:0]];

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
    irq_status         = outs[1];
    last_nodes_read    = outs[3];
    last_group         = ori_drv_out(5);
    last_passes        = ori_drv_out(6);
    last_link_recs     = ori_drv_out(7);
    last_link_captures = ori_drv_out(8);
    last_link_failed   = ori_drv_out(9);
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
      rec.ni       = 10'(ori_drv_rec(i, OriDrvRecNiEvt));
      rec.cycle    = cycle;
      rec.has_link = ori_drv_rec(i, OriDrvRecHasLink) == 1;
      if (rec.has_link) begin
        rec.link_status  = 4'(ori_drv_rec(i, OriDrvRecLinkStatus));
        rec.link_failed  = 6'(ori_drv_rec(i, OriDrvRecLinkFailedRaw));
        rec.link_kind    = ori_drv_rec(i, OriDrvRecLinkKind);
        rec.link_port    = ori_drv_rec(i, OriDrvRecLinkPort);
        rec.link_exp_seq = ori_drv_rec(i, OriDrvRecLinkExpSeq);
        rec.link_rcv_seq = ori_drv_rec(i, OriDrvRecLinkRcvSeq);
      end
      recs.push_back(rec);
    end
    lock.put(1);
  endtask

  // Arm an injection at router output port (0..4) or NI injection port (5), at site 0 (the
  // output link register) or site 1 (pre: before the replay buffer).
  task inj_arm(input int unsigned router, input int unsigned port, input int unsigned vc,
               input bit every, input bit [31:0] hdr_mask, input bit [127:0] pl_mask,
               input bit pre = 1'b0);
    int rc;
    int outs[4];
    lock.get(1);
    ori_drv_set_inj_masks(int'(hdr_mask), int'(pl_mask[31:0]), int'(pl_mask[63:32]),
                          int'(pl_mask[95:64]), int'(pl_mask[127:96]));
    run(OriDrvCmdInjectArm, router, port, vc, every, int'(pre), 0, rc, outs);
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

  task route_parity_inject(input int router, input int dst, input int phase, output int rc);
    int outs[4];
    call(OriDrvCmdInjectRouteParity, router, dst, phase, 0, 0, 0, rc, outs);
  endtask

  // Link layer. Arm a control-wire injection at log port `port` of router: fwd_mode and
  // fwd_mask on the forward control word that output port sends, bwd_mode and bwd_mask on the
  // backward word that input port returns (modes OriDrvLinkInjOff/Once/Every).
  task link_inj_arm(input int unsigned router, input int unsigned port, input int fwd_mode,
                    input bit [31:0] fwd_mask, input int bwd_mode, input bit [31:0] bwd_mask);
    int rc;
    int outs[4];
    call(OriDrvCmdLinkInjectArm, router, port, fwd_mode, int'(fwd_mask), bwd_mode, int'(bwd_mask),
         rc, outs);
    check(rc, $sformatf("link_inject_arm router %0d port %0d", router, port));
  endtask

  task link_inj_disarm(input int unsigned router, input int unsigned port);
    int rc;
    int outs[4];
    call(OriDrvCmdLinkInjectDisarm, router, port, 0, 0, 0, 0, rc, outs);
    check(rc, $sformatf("link_inject_disarm router %0d port %0d", router, port));
  endtask

  task link_inj_ctrl(input int unsigned router, input int unsigned port, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdLinkInjectCtrl, router, port, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("link_inject_ctrl router %0d port %0d", router, port));
  endtask

  // Poll LINK_INJ_CTRL until both arms read 0 (polls 0: the driver's poll limit); rc is the
  // driver's result (OriNocEnotready while still armed), not counted as a failure here.
  task link_inj_wait(input int unsigned router, input int unsigned port, input int polls,
                     output int value, output int rc);
    int outs[4];
    call(OriDrvCmdLinkInjectWaitFired, router, port, polls, 0, 0, 0, rc, outs);
    value = outs[0];
  endtask

  // Injection mask of one link-word field (OriDrvLink{Fwd,Bwd}*; vc for valid and credit,
  // else 0; bits of the field, bit 0 its lowest). Fails on an invalid field, VC or bit.
  function bit [31:0] link_mask(input int field, input int vc, input int bits);
    int m;
    m = ori_drv_link_field_mask(field, vc, bits);
    if (m == -1) fail($sformatf("link_mask field %0d vc %0d bits 0x%0h invalid", field, vc, bits));
    return (m == -1) ? 32'h0 : 32'(m);
  endfunction

  // The link-layer log of router into a record (has_link set, the error fields zero); flags:
  // OriDrvLog* (OriDrvLogNoClear reads only; by default the LINK_STATUS bits read are
  // cleared). With OriDrvLogCounters the counters are read too: link_log_count.
  task link_log_read(input int unsigned router, input int flags, output ori_top_err_rec rec,
                     input int unsigned cycle = 0);
    int rc;
    int outs[4];
    lock.get(1);
    run(OriDrvCmdLinkLogRead, router, flags, 0, 0, 0, 0, rc, outs);
    rec              = new();
    rec.router       = router;
    rec.cycle        = cycle;
    rec.has_link     = (rc == 0);
    rec.link_status  = 4'(outs[0]);
    rec.link_failed  = 6'(outs[1]);
    rec.link_kind    = ori_drv_link_rec(OriDrvRecLinkKind);
    rec.link_port    = ori_drv_link_rec(OriDrvRecLinkPort);
    rec.link_exp_seq = ori_drv_link_rec(OriDrvRecLinkExpSeq);
    rec.link_rcv_seq = ori_drv_link_rec(OriDrvRecLinkRcvSeq);
    lock.put(1);
    check(rc, $sformatf("link_log_read router %0d", router));
  endtask

  // A counter of the last link_log_read with OriDrvLogCounters (kind OriDrvLinkCnt*).
  function int link_log_count(input int unsigned port, input int unsigned kind);
    return ori_drv_link_rec(OriDrvRecLinkCnt + 7 * port + kind);
  endfunction

  // The seven link counters of a log port (index OriDrvLinkCnt*) and, at index 7, its failed
  // bit.
  task link_port_counts(input int unsigned router, input int unsigned port, output int cnt[8]);
    int rc;
    int outs[4];
    lock.get(1);
    run(OriDrvCmdLinkPortCounts, router, port, 0, 0, 0, 0, rc, outs);
    for (int k = 0; k < 4; k++) cnt[k] = outs[k];
    for (int k = 4; k < 8; k++) cnt[k] = ori_drv_out(k);
    lock.put(1);
    check(rc, $sformatf("link_port_counts router %0d port %0d", router, port));
  endtask

  task link_failed(input int unsigned router, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdLinkFailed, router, 0, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("link_failed router %0d", router));
  endtask

  task link_status(input int unsigned router, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdLinkStatus, router, 0, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    check(rc, $sformatf("link_status router %0d", router));
  endtask

  // Link-layer log offsets (reliability specification, "Link-layer log"), for the register
  // tests' node accesses.
  localparam int LinkStatus = 'hC00;
  localparam int LinkFailed = 'hC04;
  localparam int LinkCap = 'hC08;
  localparam int LinkClear = 'hC0C;
  localparam int LinkCntBase = 'hC40;
  localparam int LinkInjBase = 'hD00;

  // Every link counter of a node through link_port_counts: cnt[log port][k] (k as
  // OriDrvLinkCnt*), ports absent from `ports` read as zero without an access.
  task link_counts(input int unsigned router, input bit [5:0] ports, output int cnt[6][7]);
    int c[8];
    for (int p = 0; p < 6; p++) begin
      for (int k = 0; k < 7; k++) cnt[p][k] = 0;
      if (!ports[p]) continue;
      link_port_counts(router, p, c);
      for (int k = 0; k < 7; k++) cnt[p][k] = c[k];
    end
  endtask

  // A node access whose error is the caller's to judge: rc as the driver returns it.
  task node_access(input bit write, input int node, input int offset, input int wdata,
                   output int rdata, output int rc);
    int outs[4];
    call(write ? OriDrvCmdNodeWrite : OriDrvCmdNodeRead, node, offset, wdata, 0, 0, 0, rc, outs);
    rdata = outs[0];
  endtask

  task route_entry_restore(input int router, input int dst, input int phase);
    node_write(router, 'h400 + 4 * (2 * dst + phase), ori_drv_table_entry(router, dst, phase));
  endtask

endclass
