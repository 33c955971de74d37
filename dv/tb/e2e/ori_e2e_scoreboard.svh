// ori_e2e_scoreboard: end-to-end predictions. A reference memory (bytes written by the
// transactions of earlier phases, through the AXI4 address sequence, lanes and strobes;
// unwritten bytes read as the subordinates' initial pattern) and, per transaction, the
// expected responses: a local SLVERR or DECERR of every beat where the reference model says
// so, else the subordinates' address-dependent responses (ori_si_resp_map; an exclusive access
// through an AXI4-Lite SI answers OKAY) and, for reads, the data of the reference memory in
// the beat's lanes. Within a phase no two writes overlap and no read touches a byte written in
// the same phase, so every expectation is exact. check_phase() compares the completed items of
// every manager, then applies the phase's writes and compares each subordinate's memory.
class ori_e2e_scoreboard;

  int unsigned              strb_w;
  int unsigned              data_w;
  bit                 [7:0] ref_mem[bit                  [63:0]];
  ori_e2e_txn               phase_q                 [$];
  ori_axi_subordinate       subs[int];  // by router
  int unsigned              errors;
  int unsigned              n_checked;
  int unsigned              n_local;
  int unsigned              n_rsplit;

  function new(int unsigned bus_data_w);
    data_w    = bus_data_w;
    strb_w    = bus_data_w / 8;
    errors    = 0;
    n_checked = 0;
    n_local   = 0;
    n_rsplit  = 0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 30) $error("%s", msg);
  endfunction

  // The subordinates' initial pattern (ori_axi_subordinate::init_byte).
  function bit [7:0] ref_byte(bit [63:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : (a[7:0] ^ a[15:8] ^ a[23:16] ^ 8'h5A);
  endfunction

  function bit [63:0] word_addr(ori_axi_item it, int unsigned n);
    return ori_axi_burst::beat_addr(it.addr, int'(it.len), int'(it.size), it.burst,
                                    n) & ~64'(strb_w - 1);
  endfunction

  function void check_txn(ori_e2e_txn t);
    ori_axi_item                it;
    bit          [         1:0] exp;
    bit          [        63:0] a;
    bit          [MaxStrbW-1:0] lanes;
    it = t.it;
    n_checked++;
    if (!it.done) begin
      fail($sformatf("manager %0d: %s never completed", t.mgr, it.sprint()));
      return;
    end
    if (t.expect_code < 0) n_local++;
    if (it.is_write) begin
      if (t.expect_code == ExpectSlverr) exp = ori_pkg::AxiRespSlverr;
      else if (t.expect_code == ExpectDecerr) exp = ori_pkg::AxiRespDecerr;
      else if (t.lite_si && it.lock) exp = ori_pkg::AxiRespOkay;
      else begin
        exp = ori_pkg::AxiRespOkay;
        for (int unsigned n = 0; n <= it.len; n++) begin
          exp = ori_si_resp_map::worst(exp, ori_si_resp_map::w_resp(word_addr(it, n)));
        end
      end
      if (it.resp.size() != 1 || it.resp[0] != exp) begin
        fail($sformatf(
             "manager %0d: %s B resp %0d, expected %0d",
             t.mgr,
             it.sprint(),
             (it.resp.size() > 0) ? it.resp[0] : 0,
             exp
             ));
      end
      return;
    end
    if (it.rdata.size() != it.beats()) begin
      fail($sformatf("manager %0d: %s %0d R beats", t.mgr, it.sprint(), it.rdata.size()));
      return;
    end
    for (int unsigned n = 0; n < it.beats(); n++) begin
      a = word_addr(it, n);
      if (t.expect_code == ExpectSlverr) exp = ori_pkg::AxiRespSlverr;
      else if (t.expect_code == ExpectDecerr) exp = ori_pkg::AxiRespDecerr;
      else if (t.lite_si && it.lock) exp = ori_pkg::AxiRespOkay;
      else exp = ori_si_resp_map::r_resp(a);
      if (n > 0 && t.expect_code >= 0 && exp != it.resp[n-1]) n_rsplit++;
      if (it.resp[n] != exp) begin
        fail($sformatf(
             "manager %0d: %s beat %0d RRESP %0d, expected %0d",
             t.mgr,
             it.sprint(),
             n,
             it.resp[n],
             exp
             ));
      end
      // No beat is poisoned in this bench: RPOISON 0 on every beat (recorded at an AXI5 MI).
      if (it.rpoison_at(n)) begin
        fail($sformatf("manager %0d: %s beat %0d with RPOISON", t.mgr, it.sprint(), n));
      end
      if (t.expect_code < 0) continue;
      lanes = ori_axi_burst::lane_mask(it.addr, int'(it.len), int'(it.size), it.burst, n, strb_w);
      for (int unsigned b = 0; b < strb_w; b++) begin
        if (lanes[b] && it.rdata[n][8*b+:8] != ref_byte(a + 64'(b))) begin
          fail($sformatf(
               "manager %0d: %s beat %0d byte %0d: %0h, expected %0h",
               t.mgr,
               it.sprint(),
               n,
               b,
               it.rdata[n][8*b+:8],
               ref_byte(
                   a + 64'(b)
               )
               ));
          break;
        end
      end
    end
  endfunction

  // Checks the phase's transactions, then applies its writes and compares the memories.
  function void check_phase(string phase);
    ori_axi_item                it;
    bit          [        63:0] a;
    bit          [        63:0] lo;
    bit          [        63:0] hi;
    bit          [MaxStrbW-1:0] lanes;
    foreach (phase_q[i]) check_txn(phase_q[i]);
    foreach (phase_q[i]) begin
      it = phase_q[i].it;
      if (!it.is_write || phase_q[i].expect_code < 0 || phase_q[i].no_mem) continue;
      for (int unsigned n = 0; n < it.beats(); n++) begin
        a = word_addr(it, n);
        lanes = ori_axi_burst::lane_mask(it.addr, int'(it.len), int'(it.size), it.burst, n, strb_w);
        for (int unsigned b = 0; b < strb_w; b++) begin
          if (lanes[b] && it.wstrb[n][b]) ref_mem[a+64'(b)] = it.wdata[n][8*b+:8];
        end
      end
    end
    foreach (phase_q[i]) begin
      it = phase_q[i].it;
      if (!it.is_write || phase_q[i].expect_code < 0 || phase_q[i].no_mem) continue;
      if (!subs.exists(phase_q[i].expect_code)) begin
        fail($sformatf("%s: no subordinate at router %0d", it.sprint(), phase_q[i].expect_code));
        continue;
      end
      lo = it.addr & ~64'hFF;
      hi = lo + 64'd256;
      for (bit [63:0] x = lo; x < hi; x++) begin
        if (subs[phase_q[i].expect_code].read_byte(x) != ref_byte(x)) begin
          fail($sformatf(
               "%s: subordinate %0d byte %0h is %0h, expected %0h",
               it.sprint(),
               phase_q[i].expect_code,
               x,
               subs[phase_q[i].expect_code].read_byte(
                   x
               ),
               ref_byte(
                   x
               )
               ));
          break;
        end
      end
    end
    $display("%s: %0d transactions checked, %0d errors", phase, phase_q.size(), errors);
    phase_q.delete();
  endfunction

endclass
