// ori_drv_dpi_pkg: DPI-C imports of the fabric's C driver (sw/dpi/ori_noc_drv_dpi.c) and the
// task that serves the driver's register transfers from an APB agent that takes time.
// Contract with the testbench (integration guide, "Driver"):
// - Direct: the context tasks below run the driver at once; its register accesses call the
//   tasks the testbench exports, `export "DPI-C" task ori_tb_apb_read` (input int addr,
//   output int data) and `export "DPI-C" task ori_tb_apb_write` (input int addr, input int
//   data), with addr the byte offset in the register block. Verilator refuses timing controls
//   inside exported tasks, so there they must complete in zero time.
// - Stepped: ori_drv_run runs one command and performs each transfer that the driver asks for
//   through an ori_drv_apb_port object, whose tasks may take simulation time.
// Build: list sw/dpi/ori_noc_drv_dpi.c, sw/ori_noc_drv.c and sw/ori_noc_topo.c as sources and
// -CFLAGS -I<repo>/sw; the stepped way runs the driver on a POSIX thread.
package ori_drv_dpi_pkg;

  // Driver result codes (ori_noc_err_e of sw/ori_noc_drv.h), for the testbench's checks: a
  // given bench uses only some of them.
  /* verilator lint_off UNUSEDPARAM */
  localparam int OriNocOk = 0;
  localparam int OriNocEinval = -1;
  localparam int OriNocEid = -2;
  localparam int OriNocEversion = -3;
  localparam int OriNocEconfig = -4;
  localparam int OriNocEbusy = -5;
  localparam int OriNocEtimeout = -6;
  localparam int OriNocEchain = -7;
  localparam int OriNocEoverrun = -8;
  localparam int OriNocEverify = -9;
  localparam int OriNocEparity = -10;
  localparam int OriNocEnotable = -11;
  localparam int OriNocEstate = -12;
  localparam int OriNocEnotready = -13;
  localparam int OriNocEsaturated = -14;
  localparam int OriNocEnolink = -15;

  // Flags of OriDrvCmdIrqService and OriDrvCmdErrlogRead (ORI_NOC_LOG_* of the driver).
  localparam int OriDrvLogCounters = 1;  // also read every counter of the node
  localparam int OriDrvLogClearCounters = 2;  // also clear the counters
  localparam int OriDrvLogAllNodes = 4;  // visit every node even when IRQ_STATUS is 0
  localparam int OriDrvLogNoClear = 8;  // read only

  // Fields of a record of the last service or error-log read (ori_drv_rec).
  localparam int OriDrvRecNode = 0;
  localparam int OriDrvRecStatus = 1;  // ERR_STATUS as read
  localparam int OriDrvRecCaptured = 2;
  localparam int OriDrvRecOverflow = 3;
  localparam int OriDrvRecCntOverflow = 4;  // ERR_STATUS[2] counter overflow
  localparam int OriDrvRecTimeout = 5;
  localparam int OriDrvRecKind = 6;  // err_type_e, 7 for an NI event
  localparam int OriDrvRecPort = 7;  // log port 0..4 router input, 5 NI
  localparam int OriDrvRecVc = 8;
  localparam int OriDrvRecSyndrome = 9;
  localparam int OriDrvRecSrc = 10;
  localparam int OriDrvRecDst = 11;
  localparam int OriDrvRecNiEvt = 12;  // ni_evt_t bits of a kind-7 capture
  localparam int OriDrvRecHasCounts = 13;
  localparam int OriDrvRecCapKindRaw = 14;
  localparam int OriDrvRecCapInfoRaw = 15;
  localparam int OriDrvRecCapNiRaw = 16;
  localparam int OriDrvRecHasLink = 17;  // ERR_STATUS[4] was set and the link log was read
  localparam int OriDrvRecLinkStatus = 18;  // LINK_STATUS as read
  localparam int OriDrvRecLinkCaptured = 19;  // LINK_STATUS[0]: a first link error held
  localparam int OriDrvRecLinkOverflow = 20;
  localparam int OriDrvRecLinkCntOverflow = 21;
  localparam int OriDrvRecLinkFailed = 22;  // LINK_STATUS[3]
  localparam int OriDrvRecLinkKind = 23;  // link_err_e of the capture (1 ctrl .. 6 fail)
  localparam int OriDrvRecLinkPort = 24;  // log port of the capture
  localparam int OriDrvRecLinkExpSeq = 25;  // expected sequence number
  localparam int OriDrvRecLinkRcvSeq = 26;  // received sequence number
  localparam int OriDrvRecLinkFailedRaw = 27;  // LINK_FAILED: bit p, port p failed
  localparam int OriDrvRecLinkCapRaw = 28;  // LINK_CAP
  localparam int OriDrvRecLinkHasCounts = 29;
  localparam int OriDrvRecLinkCnt = 80;  // + 7 * log port + kind (OriDrvLinkCnt*)
  localparam int OriDrvRecCnt = 32;  // + 6 * log port + kind (kind = err_type_e - 1)
  localparam int OriDrvRecNiCnt = 68;  // + ni_evt_t bit position

  // Link counters (kind of OriDrvRecLinkCnt and OriDrvCmdLinkPortCounts' outputs).
  localparam int OriDrvLinkCntCtrl = 0;  // receiver: control-word check failed
  localparam int OriDrvLinkCntSeq = 1;  // receiver: sequence error
  localparam int OriDrvLinkCntHdr = 2;  // receiver: uncorrectable header
  localparam int OriDrvLinkCntPl = 3;  // receiver: uncorrectable payload
  localparam int OriDrvLinkCntBwd = 4;  // sender: backward-word check failed
  localparam int OriDrvLinkCntRetry = 5;  // sender: replays started
  localparam int OriDrvLinkCntReplay = 6;  // sender: flits sent again

  // Link injection modes (ori_noc_link_inj_t) and link-word fields (ori_noc_link_field_e).
  localparam int OriDrvLinkInjOff = 0;
  localparam int OriDrvLinkInjOnce = 1;  // the next word (forward: the next carrying a flit)
  localparam int OriDrvLinkInjEvery = 2;  // every word while armed
  localparam int OriDrvLinkFwdValid = 0;  // forward: valid bit of a VC
  localparam int OriDrvLinkFwdSeq = 1;  // forward: sequence number
  localparam int OriDrvLinkFwdGen = 2;  // forward: replay generation
  localparam int OriDrvLinkFwdChk = 3;  // forward: check bits
  localparam int OriDrvLinkBwdCredit = 4;  // backward: cumulative credit count of a VC
  localparam int OriDrvLinkBwdAck = 5;  // backward: expected sequence number (ACK)
  localparam int OriDrvLinkBwdNack = 6;  // backward: NACK bit
  localparam int OriDrvLinkBwdGen = 7;  // backward: replay generation
  localparam int OriDrvLinkBwdChk = 8;  // backward: check bits
  /* verilator lint_on UNUSEDPARAM */

  // Commands of the stepped way (arguments a0..a5, outputs o0..o3).
  typedef enum int {
    OriDrvCmdInit = 0,  // ori_noc_init
    OriDrvCmdBringup = 1,  // init, then compute, load and verify the up-down tables
    OriDrvCmdNodeRead = 2,  // a0 node, a1 offset; o0 value
    OriDrvCmdNodeWrite = 3,  // a0 node, a1 offset, a2 value
    OriDrvCmdSetRegion = 4,  // a0 MI router, a1 region, a2 base, a3 limit, a4 dest, a5 enable
    OriDrvCmdGetRegion = 5,  // a0 MI router, a1 region; o0 base, o1 limit, o2 dest, o3 enable
    OriDrvCmdUpdownVerify = 6,  // read back the tables of the last bring-up
    OriDrvCmdRouteInject = 7,  // a0 router, a1 dst, a2 phase: entry with inverted parity
    // Interrupts and error logs. Records: ori_drv_num_recs, ori_drv_rec.
    OriDrvCmdIrqService = 8,  // a0 flags, a1 max records (0: all 32); o0 records,
                              // o1 IRQ_STATUS at entry, o2 nodes left pending, o3 ERR_STATUS
                              // reads, ori_drv_out(4) IRQ_STATUS after the last walk, (5)
                              // ERR_GROUP of the first walk, (6) walks, (7) records with
                              // the link log, (8) of them with a link capture, (9) nodes
                              // whose LINK_STATUS.failed was read (bit per router)
    OriDrvCmdIrqStatus = 9,  // o0 IRQ_STATUS
    OriDrvCmdIrqEnable = 10,  // a0 mask (1 error, 2 timeout)
    OriDrvCmdIrqTest = 11,  // a0 mask
    OriDrvCmdCtrlSet = 12,  // a0 CTRL (1 clkgate_en, 2 err_report_en)
    OriDrvCmdCtrlGet = 13,  // o0 CTRL
    OriDrvCmdErrlogRead = 14,  // a0 node, a1 flags; record 0; o0 status, o1 kind, o2 info,
                               // o3 NI bits (raw capture registers)
    OriDrvCmdErrlogClear = 15,  // a0 node, a1 what (1 capture, 2 counters)
    OriDrvCmdErrCount = 16,  // a0 node, a1 log port, a2 kind (0..5); o0 count
    OriDrvCmdNiEvtCount = 17,  // a0 node, a1 ni_evt_t bit; o0 count
    // Error injection; masks from ori_drv_set_inj_masks.
    OriDrvCmdInjectArm = 18,  // a0 router, a1 port (0..4 output, 5 NI), a2 VC, a3 every, a4 site
    OriDrvCmdInjectDisarm = 19,  // a0 router, a1 port
    OriDrvCmdInjectCtrl = 20,  // a0 router, a1 port; o0 INJ_CTRL
    OriDrvCmdInjectWaitFired = 21,  // a0 router, a1 port, a2 polls (0: poll limit); o0 INJ_CTRL
    OriDrvCmdInjectRouteParity = 22,  // a0 router, a1 dst, a2 phase: the entry as read back,
                                      // written with inverted parity
    // Counters
    OriDrvCmdCntEnable = 23,  // a0 enable
    OriDrvCmdCntFreeze = 24,  // a0 freeze
    OriDrvCmdCntClear = 25,
    OriDrvCmdCntCtrl = 26,  // o0 CNT_CTRL
    OriDrvCmdCntPort = 27,  // a0 router, a1 output port; o0 busy, o1 flits, o2 stalls
    OriDrvCmdCntGated = 28,  // a0 router; o0 gated cycles
    OriDrvCmdCntNi = 29,  // a0 router; o0..o2 injected per class, ori_drv_out(4..6) ejected
    OriDrvCmdCntMi = 30,  // a0 router; o0 rd count, o1 rd sum, o2 rd max, o3 wr count,
                          // ori_drv_out(4) wr sum, (5) wr max, (6) rd average,
                          // (7) wr average, (8) result of the average
    // Quiesce (endpoint index masks) and NI status
    OriDrvCmdQuiesceRequest = 31,  // a0 mask
    OriDrvCmdQuiesceRelease = 32,  // a0 mask
    OriDrvCmdQuiesceWait = 33,  // a0 mask, a1 polls (0: poll limit); o0 QUIESCE_ACK
    OriDrvCmdQuiesceWaitRelease = 34,  // a0 mask, a1 polls; o0 QUIESCE_ACK
    OriDrvCmdQuiesceAck = 35,  // o0 QUIESCE_ACK
    OriDrvCmdNiStatus = 36,  // a0 router; o0 NI_STATUS, o1 NI_FENCED_CNT
    OriDrvCmdSiFenceClear = 37,  // a0 router
    // Timeouts
    OriDrvCmdTimeoutSet = 38,  // a0 MI limit, a1 prescale, a2 SI limit
    OriDrvCmdTimeoutGet = 39,  // o0 MI limit, o1 prescale, o2 SI limit
    // Error group status
    OriDrvCmdErrGroup = 40,  // o0 ERR_GROUP
    // Link layer (result OriNocEnolink without it): log port 0..4 router port, 5 NI
    OriDrvCmdLinkInjectArm = 41,  // a0 router, a1 port, a2 forward mode (OriDrvLinkInj*),
                                  // a3 forward mask, a4 backward mode, a5 backward mask
    OriDrvCmdLinkInjectDisarm = 42,  // a0 router, a1 port
    OriDrvCmdLinkInjectCtrl = 43,  // a0 router, a1 port; o0 LINK_INJ_CTRL
    OriDrvCmdLinkInjectWaitFired = 44,  // a0 router, a1 port, a2 polls; o0 LINK_INJ_CTRL
    OriDrvCmdLinkLogRead = 45,  // a0 router, a1 flags (OriDrvLog*); o0 LINK_STATUS,
                                // o1 LINK_FAILED, o2 LINK_CAP, o3 counters read; fields
                                // through ori_drv_link_rec
    OriDrvCmdLinkPortCounts = 46,  // a0 router, a1 port; o0 ctrl, o1 seq, o2 hdr, o3 pl,
                                   // ori_drv_out(4) bwd, (5) retries, (6) replayed flits,
                                   // (7) the port's failed bit
    OriDrvCmdLinkFailed = 47,  // a0 router; o0 LINK_FAILED
    OriDrvCmdLinkStatus = 48  // a0 router; o0 LINK_STATUS (nothing cleared)
  } ori_drv_cmd_e;

  // Functions without register access.
  import "DPI-C" function int ori_drv_set_scope(input string scope_name);
  import "DPI-C" function int ori_drv_set_endpoint(
    input int router,
    input int kind
  );
  import "DPI-C" function int ori_drv_table_entry(
    input int router,
    input int dst,
    input int phase
  );
  import "DPI-C" function int ori_drv_fabric(input int field);
  import "DPI-C" function string ori_drv_strerror(input int err);
  // Masks of the next OriDrvCmdInjectArm: header codeword, payload codeword words 0..3.
  import "DPI-C" function void ori_drv_set_inj_masks(
    input int hdr,
    input int pl0,
    input int pl1,
    input int pl2,
    input int pl3
  );
  // Output word i (0..15) of the last command; words 0..3 are its outputs o0..o3.
  import "DPI-C" function int ori_drv_out(input int i);
  // Records of the last OriDrvCmdIrqService or OriDrvCmdErrlogRead; field: OriDrvRec*.
  import "DPI-C" function int ori_drv_num_recs();
  import "DPI-C" function int ori_drv_rec(
    input int idx,
    input int field
  );
  // Endpoint index of a router in the endpoint table (ori_drv_set_endpoint); -1 without one.
  import "DPI-C" function int ori_drv_ep_index(input int router);
  // Codeword widths of the initialized fabric: which 0 header, 1 payload; -1 before init.
  import "DPI-C" function int ori_drv_codeword_width(input int which);
  // Link layer: a field of the last OriDrvCmdLinkLogRead (OriDrvRecLink*); the injection
  // mask of a link-word field (OriDrvLink{Fwd,Bwd}*, vc for valid and credit, bits of the
  // field; -1 when invalid); the link-word widths (which 0 forward, 1 backward codeword,
  // 2 credit count; -1 before init).
  import "DPI-C" function int ori_drv_link_rec(input int field);
  import "DPI-C" function int ori_drv_link_field_mask(
    input int field,
    input int vc,
    input int bits
  );
  import "DPI-C" function int ori_drv_link_width(input int which);

  // Direct way: context tasks whose register accesses call the exported tasks.
  import "DPI-C" context task ori_drv_init(output int result);
  import "DPI-C" context task ori_drv_run_bringup(output int result);
  import "DPI-C" context task ori_drv_node_read(
    input  int node,
    input  int offset,
    output int value,
    output int result
  );
  import "DPI-C" context task ori_drv_node_write(
    input  int node,
    input  int offset,
    input  int value,
    output int result
  );
  import "DPI-C" context task ori_drv_set_region(
    input  int mi_router,
    input  int region,
    input  int base,
    input  int limit,
    input  int dest,
    input  int enable,
    output int result
  );
  import "DPI-C" context task ori_drv_get_region(
    input  int mi_router,
    input  int region,
    output int base,
    output int limit,
    output int dest,
    output int enable,
    output int result
  );
  import "DPI-C" context task ori_drv_updown_verify(output int result);
  import "DPI-C" context task ori_drv_inject_route_parity(
    input  int router,
    input  int dst,
    input  int phase,
    output int result
  );

  // Direct way, any command: the same arguments and outputs as the stepped way.
  import "DPI-C" context task ori_drv_call(
    input  int cmd,
    input  int a0,
    input  int a1,
    input  int a2,
    input  int a3,
    input  int a4,
    input  int a5,
    output int o0,
    output int o1,
    output int o2,
    output int o3,
    output int result
  );

  // Stepped way: functions that never call an exported task.
  import "DPI-C" function int ori_drv_step_start(
    input int cmd,
    input int a0,
    input int a1,
    input int a2,
    input int a3,
    input int a4,
    input int a5
  );
  import "DPI-C" function int ori_drv_step_next(
    output int write,
    output int addr,
    output int wdata
  );
  import "DPI-C" function void ori_drv_step_rdata(input int rdata);
  import "DPI-C" function int ori_drv_step_result(
    output int o0,
    output int o1,
    output int o2,
    output int o3
  );

  // Register access of the stepped way; the testbench's APB agent implements it.
  `include "ori_drv_apb_port.svh"

  // Run one driver command, performing its transfers through port. The driver bounds every
  // poll loop, so the number of transfers is bounded. result: a driver result code.
  task automatic ori_drv_run(input ori_drv_apb_port port, input ori_drv_cmd_e cmd,
                             input int args[6], output int outs[4], output int result);
    int is_write;
    int addr;
    int wdata;
    int rdata;
    int more;
    outs = '{default: 0};
    if (ori_drv_step_start(
            int'(cmd), args[0], args[1], args[2], args[3], args[4], args[5]
        ) != 0) begin
      result = OriNocEstate;
      return;
    end
    more = ori_drv_step_next(is_write, addr, wdata);
    while (more == 1) begin
      if (is_write != 0) begin
        port.write(addr, wdata);
      end else begin
        port.read(addr, rdata);
        ori_drv_step_rdata(rdata);
      end
      more = ori_drv_step_next(is_write, addr, wdata);
    end
    result = ori_drv_step_result(outs[0], outs[1], outs[2], outs[3]);
  endtask

endpackage
