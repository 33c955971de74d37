// ori_rel_log_model: reference model of one error-log node, written from the reliability
// specification ("Error log node"). Fed one cycle of input events at a time with step().
//   cnt[p][k]   16-bit saturating counter of log port p (0..4 router input ports, 5 the NI
//               ejection port) and kind k = err_type_e - 1
//   ni_cnt[k]   NI event counters, k = ni_evt_t bit position (0 discard .. 5 timeout,
//               6 lost_rsp, 7 sub_timeout)
//   cnt_ovf     ERR_STATUS.counter overflow; every counter step (value, saturation and the
//               flag) is the C++ reference model's (ori_model_err_cnt_step)
//   capture     the first event of a capturing kind (anything but ErrHdrCorr and ErrPlCorr;
//               NI pulses with discard, poison_rsp, late_drop, timeout, lost_rsp or
//               sub_timeout, as kind 7, ERR_CAP_NI the capturing bits of the cycle); among
//               events of one cycle the lowest log port wins (either event of that port is
//               accepted when both sides of it capture in that cycle: the specification gives
//               no order there; likewise any port-5 candidate among NI ejection and NI pulse
//               events); every other capturing event in that cycle or later sets overflow
//   timeout     an NI timeout or sub_timeout pulse since the last clear of the flag
// ERR_STATUS bits 0 - 3 are write-1-to-clear each on its own (clear_status): captured
// releases the capture and keeps overflow, overflow keeps the capture; ERR_CLEAR bit 1
// zeroes the counters and keeps every flag.
// Interpretations where the specification leaves a choice are listed in the test plan.
class ori_rel_log_model;

  localparam int unsigned NumLogPorts = ori_pkg::NumPorts + 1;
  localparam int unsigned NumKinds = 6;
  localparam int unsigned NumNiEvt = 8;
  localparam int unsigned CntMax = 32'hFFFF;
  // sub_timeout, lost_rsp, timeout, late_drop, poison_rsp, discard (not decerr, proto_err)
  localparam int unsigned CapNiMask = 32'b1111_0011;

  typedef struct packed {
    logic [2:0] kind;
    logic [2:0] port;
    logic [1:0] vc;
    logic [7:0] syndrome;
    logic [4:0] src;
    logic [4:0] dst;
    logic [7:0] ni;
  } cap_t;

  int unsigned cnt[NumLogPorts][NumKinds];
  int unsigned ni_cnt[NumNiEvt];
  bit cap_valid;
  cap_t cap_ok[$];  // acceptable captures (more than one only in a same-port tie)
  bit overflow;
  bit timeout;
  bit cnt_ovf;

  function new();
    reset();
  endfunction

  function void reset();
    clear_counters();
    clear_status(4'hF);
  endfunction

  function void clear_counters();
    for (int p = 0; p < NumLogPorts; p++) for (int k = 0; k < NumKinds; k++) cnt[p][k] = 0;
    for (int k = 0; k < NumNiEvt; k++) ni_cnt[k] = 0;
  endfunction

  // A write of ERR_STATUS: each bit written 1 is cleared (0 captured, 1 overflow, 2 counter
  // overflow, 3 timeout).
  function void clear_status(bit [3:0] bits);
    if (bits[0]) begin
      cap_valid = 1'b0;
      cap_ok.delete();
    end
    if (bits[1]) overflow = 1'b0;
    if (bits[2]) cnt_ovf = 1'b0;
    if (bits[3]) timeout = 1'b0;
  endfunction

  // One event at a counter of value: the model's step; returns the new value and sets the
  // flag when the model says the event sets it.
  function int unsigned cnt_event(int unsigned value);
    int r;
    r = ori_model_rel_dpi_pkg::ori_model_err_cnt_step(int'(value), int'(cnt_ovf), 1, 0, 0);
    if (r < 0) $error("rel log model: counter step refused (value 0x%0h)", value);
    if (r[17]) cnt_ovf = 1'b1;
    return 32'(r[15:0]);
  endfunction

  function bit saturated();
    for (int p = 0; p < NumLogPorts; p++)
    for (int k = 0; k < NumKinds; k++) if (cnt[p][k] == CntMax) return 1'b1;
    for (int k = 0; k < NumNiEvt; k++) if (ni_cnt[k] == CntMax) return 1'b1;
    return 1'b0;
  endfunction

  static function bit captures(ori_pkg::err_type_e kind);
    return (kind != ori_pkg::ErrNone) && (kind != ori_pkg::ErrHdrCorr) &&
        (kind != ori_pkg::ErrPlCorr);
  endfunction

  static function cap_t evt_cap(int unsigned port, ori_pkg::err_evt_t e);
    cap_t c;
    c          = '0;
    c.kind     = 3'(e.kind);
    c.port     = 3'(port);
    c.vc       = e.vc;
    c.syndrome = e.syndrome;
    c.src      = e.src;
    c.dst      = e.dst;
    return c;
  endfunction

  function void count(int unsigned port, ori_pkg::err_evt_t e);
    int unsigned k;
    if (e.kind == ori_pkg::ErrNone || int'(e.kind) > NumKinds) return;
    k            = int'(e.kind) - 1;
    cnt[port][k] = cnt_event(cnt[port][k]);
  endfunction

  // One cycle of inputs: hdr[p], pl[p] for log ports 0..5 (5: the NI ejection port) and the
  // NI event pulses.
  function void step(ori_pkg::err_evt_t hdr[NumLogPorts], ori_pkg::err_evt_t pl[NumLogPorts],
                     ori_pkg::ni_evt_t ni);
    cap_t cands    [$];
    int   win_port;
    cap_t c;
    for (int p = 0; p < NumLogPorts; p++) begin
      count(p, hdr[p]);
      count(p, pl[p]);
      if (captures(hdr[p].kind)) cands.push_back(evt_cap(p, hdr[p]));
      if (captures(pl[p].kind)) cands.push_back(evt_cap(p, pl[p]));
    end
    for (int k = 0; k < NumNiEvt; k++) begin
      if (ni[k]) ni_cnt[k] = cnt_event(ni_cnt[k]);
    end
    if (ni.timeout || ni.sub_timeout) timeout = 1'b1;
    if ((8'(ni) & 8'(CapNiMask)) != 0) begin
      c      = '0;
      c.kind = 3'd7;
      c.port = 3'd5;
      c.ni   = 8'(ni) & 8'(CapNiMask);
      cands.push_back(c);
    end
    if (cands.size() == 0) return;
    if (cap_valid) begin
      overflow = 1'b1;
      return;
    end
    cap_valid = 1'b1;
    win_port  = int'(cands[0].port);
    foreach (cands[i]) begin
      if (int'(cands[i].port) == win_port) cap_ok.push_back(cands[i]);
    end
    if (cands.size() > 1) overflow = 1'b1;
  endfunction

endclass
