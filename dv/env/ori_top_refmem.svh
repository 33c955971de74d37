// ori_top_refmem: reference memory of the end-to-end scoreboard for the address space of one
// SI (addresses as the SI passes them on, i.e. the manager's AxADDR). A byte is known with its
// value, or unknown (written by a transaction whose outcome the bench cannot tell, e.g. one
// lost in a reset); unwritten bytes hold the subordinate's initial pattern. For reads each
// byte also records whether a write to it is in flight and when one last started or ended:
// a read byte is checked only when no write to it was in flight at any time during the read,
// since AXI does not order a read against a concurrent write.
class ori_top_refmem;

  bit                 [7:0] val[bit                                                     [63:0]];
  bit                       unknown[bit                                                 [63:0]];
  int unsigned              inflight[bit                                                [63:0]];
  time                      touched[bit                                                 [63:0]];
  ori_axi_subordinate       sub;  // the SI's subordinate: initial pattern, final state
  int unsigned              strb_w;

  function new(ori_axi_subordinate sub, int unsigned strb_w);
    this.sub    = sub;
    this.strb_w = strb_w;
  endfunction

  // The bytes a write burst writes: the beat's lanes with their strobe set, as address and
  // data queues.
  function void write_bytes(ori_axi_item it, ref bit [63:0] addrs[$], ref bit [7:0] data[$]);
    bit [        63:0] a;
    bit [MaxStrbW-1:0] lanes;
    addrs.delete();
    data.delete();
    for (int unsigned k = 0; k <= int'(it.len) && k < it.wdata.size(); k++) begin
      a     = ori_axi_burst::beat_addr(it.addr, it.len, it.size, it.burst, k);
      lanes = ori_axi_burst::lane_mask(it.addr, it.len, it.size, it.burst, k, strb_w);
      a     = a & ~64'(strb_w - 1);
      for (int unsigned b = 0; b < strb_w; b++) begin
        if (lanes[b] && it.wstrb[k][b]) begin
          addrs.push_back(a + 64'(b));
          data.push_back(it.wdata[k][8*b+:8]);
        end
      end
    end
  endfunction

  function void write_sent(ori_axi_item it);
    bit [63:0] addrs[$];
    bit [ 7:0] data [$];
    write_bytes(it, addrs, data);
    foreach (addrs[i]) begin
      if (!inflight.exists(addrs[i])) inflight[addrs[i]] = 0;
      inflight[addrs[i]]++;
      touched[addrs[i]] = $time;
    end
  endfunction

  // A write that completed with OKAY (applied) or whose outcome is unknown (dropped).
  function void write_end(ori_axi_item it, bit applied);
    bit [63:0] addrs[$];
    bit [ 7:0] data [$];
    write_bytes(it, addrs, data);
    foreach (addrs[i]) begin
      if (inflight.exists(addrs[i]) && inflight[addrs[i]] > 0) inflight[addrs[i]]--;
      touched[addrs[i]] = $time;
      if (applied) begin
        val[addrs[i]]     = data[i];
        unknown[addrs[i]] = 1'b0;
      end else begin
        unknown[addrs[i]] = 1'b1;
      end
    end
  endfunction

  // A write that never reached its subordinate (DECERR or SLVERR): only the in-flight mark
  // is undone.
  function void write_void(ori_axi_item it);
    bit [63:0] addrs[$];
    bit [ 7:0] data [$];
    write_bytes(it, addrs, data);
    foreach (addrs[i]) begin
      if (inflight.exists(addrs[i]) && inflight[addrs[i]] > 0) inflight[addrs[i]]--;
    end
  endfunction

  // Expected byte: 1 when it can be checked for a read sent at t_sent, value in v.
  function bit expect_byte(bit [63:0] a, time t_sent, output bit [7:0] v);
    v = 8'h00;
    if (inflight.exists(a) && inflight[a] > 0) return 1'b0;
    if (touched.exists(a) && touched[a] >= t_sent) return 1'b0;
    if (unknown.exists(a) && unknown[a]) return 1'b0;
    v = val.exists(a) ? val[a] : sub.init_byte(a);
    return 1'b1;
  endfunction

  // Compares the read data of an OKAY read with the reference; returns the mismatching bytes
  // (first one described in msg) and counts the checked bytes in checked.
  function int unsigned check_read(ori_axi_item it, time t_sent, output string msg,
                                   ref int unsigned checked);
    bit          [        63:0] a;
    bit          [MaxStrbW-1:0] lanes;
    bit          [         7:0] v;
    int unsigned                bad;
    bad = 0;
    msg = "";
    for (int unsigned k = 0; k <= int'(it.len) && k < it.rdata.size(); k++) begin
      a     = ori_axi_burst::beat_addr(it.addr, it.len, it.size, it.burst, k);
      lanes = ori_axi_burst::lane_mask(it.addr, it.len, it.size, it.burst, k, strb_w);
      a     = a & ~64'(strb_w - 1);
      // A beat answered with an error carries no data to check.
      if (k < it.resp.size() && it.resp[k] != ori_pkg::AxiRespOkay) continue;
      for (int unsigned b = 0; b < strb_w; b++) begin
        if (!lanes[b]) continue;
        if (!expect_byte(a + 64'(b), t_sent, v)) continue;
        checked++;
        if (it.rdata[k][8*b+:8] != v) begin
          if (bad == 0) begin
            msg = $sformatf(
                "beat %0d byte 0x%0h: read 0x%02h expected 0x%02h",
                k,
                a + 64'(b),
                it.rdata[k][8*b+:8],
                v
            );
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // Final state: every known byte equals the subordinate's memory. Returns mismatches.
  function int unsigned check_final(ref int unsigned checked);
    int unsigned bad;
    bad = 0;
    foreach (val[a]) begin
      if (unknown.exists(a) && unknown[a]) continue;
      if (inflight.exists(a) && inflight[a] > 0) continue;
      checked++;
      if (sub.read_byte(a) != val[a]) begin
        if (bad < 4) begin
          $error("refmem %s byte 0x%0h: subordinate holds 0x%02h expected 0x%02h", sub.name, a,
                 sub.read_byte(a), val[a]);
        end
        bad++;
      end
    end
    return bad;
  endfunction

endclass
