// ori_tb_cnt_node: the counter node's registers at chain offsets 0x800 - 0xBFF (register
// specification, "Performance counters"), as a node register port model for the chain bench.
// Read-only words (the port counters and their +0xC word, GATED_CYCLES, NI_INJ_FLITS,
// NI_EJ_FLITS, the MI counts, latency sums and maxima, NI_STATUS, NI_FENCED_CNT) read a value
// of this model: a pattern of the stop index and offset, the +0xC words 0, LAT_MAX 16 bits,
// NI_STATUS 3 bits; a write of one answers err. NI_CTRL: a write is accepted (counted in
// num_fence_clear when bit 0 is set), a read returns 0. Every other offset and every offset
// that is not word-aligned answers err, without effect (the chain bench checks that the stop
// carries what the node answers).
// An offset below 0x800 or from 0xC00 up reaching this node is a decode error of the stop.
class ori_tb_cnt_node extends ori_tb_node_model;

  int unsigned stop_id;
  int unsigned num_fence_clear;

  function new(string name, virtual ori_tb_node_if vif, bit present, int unsigned stop_id_val);
    super.new(name, vif, present);
    this.stop_id    = stop_id_val;
    num_fence_clear = 0;
  endfunction

  // Read value of a read-only word.
  function bit [31:0] ro_value(bit [11:0] addr);
    bit [31:0] v;
    v = {8'(stop_id), 8'hC0, 4'h0, addr} ^ {addr, 20'h5A5A5};
    if (addr < 12'h850 && addr[3:2] == 2'd3) return 32'h0;  // +0xC of a port: reads 0
    if (addr == CntMiRdLatMax || addr == CntMiWrLatMax) return {16'h0, v[15:0]};
    if (addr == CntNiStatus) return {29'h0, v[2:0]};
    return v;
  endfunction

  virtual function void access (input bit write, input bit [ori_pkg::NodeAddrW-1:0] addr,
                                input bit [ori_pkg::NodeDataW-1:0] wdata,
                                output bit [ori_pkg::NodeDataW-1:0] rdata, output bit err);
    int unsigned knd;
    rdata = '0;
    err   = 1'b1;
    if (addr < CntBase || addr >= NodeEnd) begin
      $error("%s: counter node got offset 0x%03h", name, addr);
      errors++;
      return;
    end
    knd = cnt_word_kind(addr);
    if (knd == CntWordNone) return;
    if (knd == CntWordRo) begin
      if (write) return;
      err   = 1'b0;
      rdata = ro_value(addr);
      return;
    end
    // NI_CTRL
    err = 1'b0;
    if (write && wdata[0]) num_fence_clear++;
  endfunction

endclass
