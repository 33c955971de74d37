// ori_top_drv: the environment's way to the fabric's C driver (sw/) over DPI, stepped way
// (ori_drv_dpi_pkg::ori_drv_run): every register access the driver makes is one APB transfer
// of the APB agent. One command at a time: a semaphore serializes the tests, the interrupt
// agent and the injection sequence. Functions:
//   node_read / node_write      one status-chain access by the driver (node registers:
//                               error logs, injection, route tables, MI regions)
//   irq_enable, timeout_setup   global registers IRQ_ENABLE, TIMEOUT_LIMIT, TIMEOUT_PRESCALE
//   service                     interrupt service: IRQ_STATUS, then every node's ERR_STATUS;
//                               for a node that flags an error or a timeout its capture is
//                               read and cleared (ERR_CLEAR[0]); counters are not cleared
//   inj_arm, inj_ctrl           error injection registers of a router output port or NI
//                               injection port (log port 5); a mask word is written only
//                               when it differs from the value last written (a NoC reset
//                               zeroes them: call forget_masks)
//   err_count, ni_evt_count     the node's counters
//   route_parity_inject         a route-table entry rewritten with inverted parity (driver)
//   route_entry_restore         the entry of the driver's last bring-up written back
// The driver of this release has commands for node accesses, regions and route tables only;
// the global registers (IRQ_STATUS, IRQ_ENABLE, TIMEOUT_*) are reached by the APB agent
// directly (glob_read, glob_write), and the service and injection sequences are built here
// from the driver's node accesses, until the driver's own interrupt service, error-log,
// injection and timeout functions are in its DPI bridge.
class ori_top_drv;

  ori_top_apb_port         port;
  std::semaphore           lock;
  int unsigned             calls;
  int unsigned             errors;
  int unsigned             num_routers;
  // Mask registers as last written, per {router, port} (reset value 0): only changed words
  // are written again.
  bit              [ 31:0] hdr_mask_q[bit [15:0]];
  bit              [127:0] pl_mask_q[bit  [15:0]];

  // Register offsets (register document; reliability specification, "Error log node")
  localparam int TimeoutLimit = 'h018;
  localparam int TimeoutPrescale = 'h01C;
  localparam int IrqStatus = 'h040;
  localparam int IrqEnable = 'h044;
  localparam int ErrStatus = 'h200;
  localparam int ErrClear = 'h204;
  localparam int ErrCapKind = 'h208;
  localparam int ErrCapInfo = 'h20C;
  localparam int ErrCapNi = 'h210;
  localparam int ErrCnt = 'h220;
  localparam int NiEvtCnt = 'h2E0;
  localparam int InjBase = 'h300;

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
    int args[6];
    args = '{a0, a1, a2, a3, a4, a5};
    lock.get(1);
    ori_drv_run(port, cmd, args, outs, rc);
    calls++;
    lock.put(1);
  endtask

  task node_read(input int node, input int offset, output int value);
    int rc;
    int outs[4];
    call(OriDrvCmdNodeRead, node, offset, 0, 0, 0, 0, rc, outs);
    value = outs[0];
    if (rc != 0)
      fail($sformatf("node %0d read 0x%03h: %s (%0d)", node, offset, ori_drv_strerror(rc), rc));
  endtask

  task node_write(input int node, input int offset, input int value);
    int rc;
    int outs[4];
    call(OriDrvCmdNodeWrite, node, offset, value, 0, 0, 0, rc, outs);
    if (rc != 0)
      fail($sformatf("node %0d write 0x%03h: %s (%0d)", node, offset, ori_drv_strerror(rc), rc));
  endtask

  // Global registers by the APB agent (see the header).
  task glob_read(input int addr, output int value);
    lock.get(1);
    port.read(addr, value);
    lock.put(1);
  endtask

  task glob_write(input int addr, input int value);
    lock.get(1);
    port.write(addr, value);
    lock.put(1);
  endtask

  task irq_enable(input bit error, input bit timeout);
    glob_write(IrqEnable, {30'd0, timeout, error});
  endtask

  // MI timeout: limit in ticks, a tick every prescale + 1 NoC cycles.
  task timeout_setup(input int unsigned limit, input int unsigned prescale);
    glob_write(TimeoutPrescale, int'(prescale));
    glob_write(TimeoutLimit, int'(limit));
  endtask

  // Interrupt service: the records of every node that flags an error or a timeout, each
  // capture cleared after it was read.
  task service(output ori_top_err_rec recs[$], output int irq_status, input int unsigned cycle);
    int             st;
    int             v;
    ori_top_err_rec rec;
    recs.delete();
    glob_read(IrqStatus, irq_status);
    for (int unsigned r = 0; r < num_routers; r++) begin
      node_read(r, ErrStatus, st);
      if ((st & 'hB) == 0) continue;
      rec        = new();
      rec.router = r;
      rec.status = st;
      rec.cycle  = cycle;
      node_read(r, ErrCapKind, v);
      rec.kind = v & 7;
      rec.port = (v >> 4) & 7;
      rec.vc   = (v >> 8) & 3;
      node_read(r, ErrCapInfo, v);
      rec.syndrome = v & 'hFF;
      rec.src      = (v >> 16) & 'h1F;
      rec.dst      = (v >> 24) & 'h1F;
      node_read(r, ErrCapNi, v);
      rec.ni = 8'(v);
      node_write(r, ErrClear, 1);
      recs.push_back(rec);
    end
  endtask

  // Arm an injection at router output port (0..4) or NI injection port (5).
  task inj_arm(input int unsigned router, input int unsigned port, input int unsigned vc,
               input bit every, input bit [31:0] hdr_mask, input bit [127:0] pl_mask);
    int        base;
    bit [15:0] key;
    base = InjBase + 32 * int'(port);
    key  = {router[7:0], port[7:0]};
    if (!hdr_mask_q.exists(key)) begin
      hdr_mask_q[key] = '0;
      pl_mask_q[key]  = '0;
    end
    if (hdr_mask_q[key] != hdr_mask) node_write(router, base + 4, int'(hdr_mask));
    for (int k = 0; k < 4; k++) begin
      if (pl_mask_q[key][32*k+:32] != pl_mask[32*k+:32])
        node_write(router, base + 8 + 4 * k, int'(pl_mask[32*k+:32]));
    end
    hdr_mask_q[key] = hdr_mask;
    pl_mask_q[key]  = pl_mask;
    node_write(router, base, int'({vc[1:0], every, 1'b1}));
  endtask

  function void forget_masks();
    hdr_mask_q.delete();
    pl_mask_q.delete();
  endfunction

  task inj_ctrl(input int unsigned router, input int unsigned port, output int value);
    node_read(router, InjBase + 32 * int'(port), value);
  endtask

  task inj_disarm(input int unsigned router, input int unsigned port);
    node_write(router, InjBase + 32 * int'(port), 0);
  endtask

  task err_count(input int unsigned router, input int unsigned port, input int unsigned kind,
                 output int value);
    node_read(router, ErrCnt + 32 * int'(port) + 4 * int'(kind), value);
  endtask

  task ni_evt_count(input int unsigned router, input int unsigned k, output int value);
    node_read(router, NiEvtCnt + 4 * int'(k), value);
  endtask

  task route_parity_inject(input int router, input int dst, input int phase, output int rc);
    int outs[4];
    call(OriDrvCmdRouteInject, router, dst, phase, 0, 0, 0, rc, outs);
  endtask

  task route_entry_restore(input int router, input int dst, input int phase);
    node_write(router, 'h400 + 4 * (2 * dst + phase), ori_drv_table_entry(router, dst, phase));
  endtask

endclass
