// ori_top_hooks: the bring-up and power hooks as the top-level tests reach them, all through
// the fabric's C driver over DPI (driver document: "Counters", "Quiesce and NI status"; CTRL
// through ori_noc_ctrl_set / _get): counter control, the counters of one router position,
// the clock-gate enable, quiesce by register and the NI status. Every call that fails counts
// in errors with the driver's error text.
//   cnt_port(r, p, c), cnt_ni(r, c), cnt_mi(r, c), cnt_gated(r, n)   counter reads
//   cnt_all(snap)           every port, NI and gated counter of every router (one snapshot)
//   cnt_enable, cnt_freeze, cnt_clear, ctrl_set, ctrl_get
//   quiesce_request(mask), quiesce_release(mask), quiesce_wait(mask, ok), quiesce_ack(ack)
//   ni_status(r, status, fenced)
class ori_top_hooks;

  typedef struct {
    int unsigned busy;
    int unsigned flits;
    int unsigned stalls;
  } port_cnt_t;

  typedef struct {
    int unsigned inj[3];
    int unsigned ej[3];
  } ni_cnt_t;

  typedef struct {
    int unsigned rd_count;
    int unsigned rd_lat_sum;
    int unsigned rd_lat_max;
    int unsigned wr_count;
    int unsigned wr_lat_sum;
    int unsigned wr_lat_max;
  } mi_cnt_t;

  typedef struct {
    port_cnt_t   port[ori_pkg::MaxRouters][ori_pkg::NumPorts];
    ni_cnt_t     ni[ori_pkg::MaxRouters];
    int unsigned gated[ori_pkg::MaxRouters];
  } snap_t;

  ori_top_env  env;
  int unsigned errors;

  function new(ori_top_env env);
    this.env = env;
    errors   = 0;
  endfunction

  function void fail(string msg);
    $error("hooks: %s", msg);
    errors++;
  endfunction

  task call(input string what, input ori_drv_cmd_e cmd, input int a0, input int a1, input int a2,
            output int outs[4]);
    int rc;
    env.drv.call(cmd, a0, a1, a2, 0, 0, 0, rc, outs);
    if (rc != 0) fail($sformatf("%s: %s (%0d)", what, ori_drv_strerror(rc), rc));
  endtask

  task cnt_port(input int unsigned r, input int unsigned p, output port_cnt_t c);
    int outs[4];
    call($sformatf("counters of router %0d port %0d", r, p), OriDrvCmdCntPort, r, p, 0, outs);
    c.busy   = outs[0];
    c.flits  = outs[1];
    c.stalls = outs[2];
  endtask

  task cnt_ni(input int unsigned r, output ni_cnt_t c);
    int outs[4];
    call($sformatf("NI counters of router %0d", r), OriDrvCmdCntNi, r, 0, 0, outs);
    for (int k = 0; k < 3; k++) begin
      c.inj[k] = outs[k];
      c.ej[k]  = ori_drv_out(4 + k);
    end
  endtask

  task cnt_mi(input int unsigned r, output mi_cnt_t c);
    int outs[4];
    call($sformatf("MI counters of router %0d", r), OriDrvCmdCntMi, r, 0, 0, outs);
    c.rd_count   = outs[0];
    c.rd_lat_sum = outs[1];
    c.rd_lat_max = outs[2];
    c.wr_count   = outs[3];
    c.wr_lat_sum = ori_drv_out(4);
    c.wr_lat_max = ori_drv_out(5);
  endtask

  task cnt_gated(input int unsigned r, output int unsigned n);
    int outs[4];
    call($sformatf("GATED_CYCLES of router %0d", r), OriDrvCmdCntGated, r, 0, 0, outs);
    n = outs[0];
  endtask

  task cnt_all(output snap_t s);
    for (int unsigned r = 0; r < env.cfg.num_routers; r++) begin
      for (int unsigned p = 0; p < ori_pkg::NumPorts; p++) cnt_port(r, p, s.port[r][p]);
      cnt_ni(r, s.ni[r]);
      cnt_gated(r, s.gated[r]);
    end
  endtask

  task cnt_enable(input bit en);
    int outs[4];
    call("counter enable", OriDrvCmdCntEnable, en, 0, 0, outs);
  endtask

  task cnt_freeze(input bit fr);
    int outs[4];
    call("counter freeze", OriDrvCmdCntFreeze, fr, 0, 0, outs);
  endtask

  task cnt_clear();
    int outs[4];
    call("counter clear", OriDrvCmdCntClear, 0, 0, 0, outs);
  endtask

  task ctrl_set(input int unsigned ctrl);
    int outs[4];
    call("CTRL write", OriDrvCmdCtrlSet, ctrl, 0, 0, outs);
  endtask

  task ctrl_get(output int unsigned ctrl);
    int outs[4];
    call("CTRL read", OriDrvCmdCtrlGet, 0, 0, 0, outs);
    ctrl = outs[0];
  endtask

  task quiesce_request(input int unsigned mask);
    int outs[4];
    call($sformatf("quiesce request 0x%0h", mask), OriDrvCmdQuiesceRequest, mask, 0, 0, outs);
  endtask

  task quiesce_release(input int unsigned mask);
    int outs[4];
    call($sformatf("quiesce release 0x%0h", mask), OriDrvCmdQuiesceRelease, mask, 0, 0, outs);
  endtask

  // Polls QUIESCE_ACK until every bit of mask is set (set = 1) or clear (set = 0); ok = 0
  // when the driver's bound was reached (not counted as an error here).
  task quiesce_wait(input int unsigned mask, input bit set, input int unsigned polls, output bit ok,
                    output int unsigned ack);
    int rc;
    int outs[4];
    env.drv.call(set ? OriDrvCmdQuiesceWait : OriDrvCmdQuiesceWaitRelease, mask, polls, 0, 0, 0, 0,
                 rc, outs);
    ok  = (rc == 0);
    ack = outs[0];
    if (rc != 0 && rc != -13) fail($sformatf("quiesce wait: %s (%0d)", ori_drv_strerror(rc), rc));
  endtask

  task quiesce_ack(output int unsigned ack);
    int outs[4];
    call("QUIESCE_ACK read", OriDrvCmdQuiesceAck, 0, 0, 0, outs);
    ack = outs[0];
  endtask

  task ni_status(input int unsigned r, output int unsigned status, output int unsigned fenced);
    int outs[4];
    call($sformatf("NI status of router %0d", r), OriDrvCmdNiStatus, r, 0, 0, outs);
    status = outs[0];
    fenced = outs[1];
  endtask

endclass
