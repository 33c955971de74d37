// ori_cnt_model: the counter node as the register specification describes it (counter node
// registers; "Performance counters"), written from that text and never from the RTL. step()
// takes the values at the node's inputs in one cycle, read() gives the expected answer of one
// node register access.
//
// Rules: a counter counts its event while enable is set and freeze clear; clear zeroes every
// counter, and the events of the clear cycle count from zero when counting is on; every
// counter saturates at 0xFFFFFFFF (a latency sum adds the 16-bit latency); LAT_MAX holds the
// largest counted latency and follows freeze and clear; NI_STATUS mirrors the NI's state and
// ignores freeze; absent ports, NI and MI read 0; at an MI NI_FENCED_CNT and NI_STATUS.fenced
// read 0; NI_CTRL reads 0; err for a write to a read-only register, a misaligned offset and
// every unmapped offset of 0x800 - 0xBFF.
class ori_cnt_model;
  localparam longint unsigned Max = 64'hFFFF_FFFF;
  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam int unsigned NumClasses = ori_pkg::NumClasses;

  bit [NumPorts-1:0] port_en;
  bit has_ni;
  bit has_mi;
  bit has_si;

  longint unsigned port_cnt[NumPorts][3];  // busy, flits, stall
  longint unsigned gated;
  longint unsigned ni_inj[NumClasses];
  longint unsigned ni_ej[NumClasses];
  longint unsigned mi[6];  // rd count, sum, max, wr count, sum, max
  longint unsigned fenced_cnt;
  bit [2:0] ni_status;

  function new(bit [NumPorts-1:0] port_en, bit has_ni, bit has_mi, bit has_si);
    this.port_en = port_en;
    this.has_ni  = has_ni;
    this.has_mi  = has_mi;
    this.has_si  = has_si;
    reset();
  endfunction

  function void reset();
    foreach (port_cnt[p, k]) port_cnt[p][k] = 0;
    foreach (ni_inj[c]) begin
      ni_inj[c] = 0;
      ni_ej[c]  = 0;
    end
    foreach (mi[i]) mi[i] = 0;
    gated      = 0;
    fenced_cnt = 0;
    ni_status  = '0;
  endfunction

  static function void acc(ref longint unsigned v, input bit ev, input longint unsigned inc,
                           input bit count, input bit clear);
    if (clear) v = (count && ev) ? inc : 0;
    else if (count && ev) v = (v + inc > Max) ? Max : v + inc;
  endfunction

  static function void acc_max(ref longint unsigned v, input bit ev, input longint unsigned lat,
                               input bit count, input bit clear);
    if (clear) v = (count && ev) ? lat : 0;
    else if (count && ev && lat > v) v = lat;
  endfunction

  function void step(ori_pkg::cnt_ctrl_t c, ori_pkg::port_perf_t [NumPorts-1:0] rp, logic gate,
                     ori_pkg::ni_perf_t np, ori_pkg::mi_perf_t mp, ori_pkg::ni_stat_t ns);
    bit count;
    bit clear;
    count = c.enable && !c.freeze;
    clear = c.clear;
    for (int p = 0; p < NumPorts; p++) begin
      acc(port_cnt[p][0], rp[p].busy, 1, count, clear);
      acc(port_cnt[p][1], rp[p].flit, 1, count, clear);
      acc(port_cnt[p][2], rp[p].stall, 1, count, clear);
    end
    acc(gated, gate, 1, count, clear);
    for (int k = 0; k < NumClasses; k++) begin
      acc(ni_inj[k], np.inj[k], 1, count, clear);
      acc(ni_ej[k], np.ej[k], 1, count, clear);
    end
    acc(mi[0], mp.rd_done, 1, count, clear);
    acc(mi[1], mp.rd_done, longint'(mp.rd_lat), count, clear);
    acc_max(mi[2], mp.rd_done, longint'(mp.rd_lat), count, clear);
    acc(mi[3], mp.wr_done, 1, count, clear);
    acc(mi[4], mp.wr_done, longint'(mp.wr_lat), count, clear);
    acc_max(mi[5], mp.wr_done, longint'(mp.wr_lat), count, clear);
    acc(fenced_cnt, ns.fenced_rsp, 1, count, clear);
    ni_status = {ns.fenced, ns.quiesce_ack, ns.quiesce_req};
  endfunction

  // Whether an offset of 0x800 - 0xBFF is a register of the map.
  static function bit mapped(int unsigned off);
    if (off[1:0] != 2'b00 || off < 'h800 || off > 'hBFF) return 0;
    if (off < 'h850) return 1;  // port blocks, including their fourth word (reads 0)
    if (off == 'h850) return 1;
    if (off >= 'h860 && off <= 'h868) return 1;
    if (off >= 'h870 && off <= 'h878) return 1;
    if (off >= 'h880 && off <= 'h894) return 1;
    return off == 'h8A0 || off == 'h8A4 || off == 'h8A8;
  endfunction

  // Expected read data and err of a read at off.
  function void read(int unsigned off, output bit [31:0] data, output bit err);
    data = '0;
    err  = !mapped(off);
    if (err) return;
    if (off < 'h850) begin
      int unsigned p = (off - 'h800) / 16;
      int unsigned w = (off / 4) % 4;
      if (w < 3 && port_en[p]) data = 32'(port_cnt[p][w]);
    end else if (off == 'h850) begin
      data = 32'(gated);
    end else if (off >= 'h860 && off <= 'h878) begin
      int unsigned c = (off % 16) / 4;
      if (has_ni) data = 32'((off < 'h870) ? ni_inj[c] : ni_ej[c]);
    end else if (off >= 'h880 && off <= 'h894) begin
      if (has_mi) data = 32'(mi[(off-'h880)/4]);
    end else if (off == 'h8A0) begin
      if (has_ni) data = 32'({has_si && ni_status[2], ni_status[1:0]});
    end else if (off == 'h8A4) begin
      if (has_si) data = 32'(fenced_cnt);
    end
  endfunction

  // Expected err of a write at off: only NI_CTRL is writable.
  static function bit write_err(int unsigned off);
    return !mapped(off) || off != 'h8A8;
  endfunction

endclass
