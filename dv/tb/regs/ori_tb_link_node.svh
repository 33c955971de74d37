// ori_tb_link_node: the link-layer log's registers at chain offsets 0xC00 - 0xFFF (reliability
// specification, "Link-layer log"), as a node register port model for the chain bench: the
// chain bench checks that the stop carries what the node answers, so the model keeps the
// register map's outline only. LINK_STATUS, LINK_FAILED and LINK_CAP (0xC00 - 0xC08) and the
// counters (0xC40 + 32p + 4k, p 0 .. 5, k 0 .. 6) read a pattern of the stop index and offset,
// and a write of them answers err (LINK_STATUS is write-1-to-clear: a write is accepted);
// LINK_CLEAR (0xC0C) accepts writes and reads 0; the injection registers (0xD00 + 16p + 4w,
// w 0 .. 2) are read/write storage; every other offset answers err, without effect.
// An offset below 0xC00 reaching this node is a decode error of the stop.
class ori_tb_link_node extends ori_tb_node_model;

  int unsigned stop_id;
  bit [31:0] inj[bit [11:0]];

  function new(string name, virtual ori_tb_node_if vif, bit present, int unsigned stop_id_val);
    super.new(name, vif, present);
    this.stop_id = stop_id_val;
  endfunction

  virtual function void access (input bit write, input bit [ori_pkg::NodeAddrW-1:0] addr,
                                input bit [ori_pkg::NodeDataW-1:0] wdata,
                                output bit [ori_pkg::NodeDataW-1:0] rdata, output bit err);
    bit [31:0] pattern;
    rdata   = '0;
    err     = 1'b1;
    pattern = {8'(stop_id), 8'hD1, 4'h0, addr} ^ {addr, 20'hA5A5A};
    if (addr < NodeEnd) begin
      $error("%s: link node got offset 0x%03h", name, addr);
      errors++;
      return;
    end
    if (addr[1:0] != 2'b00) return;
    if (addr == 12'hC00) begin
      err   = 1'b0;
      rdata = write ? 32'h0 : (pattern & 32'hF);
    end else if (addr == 12'hC04 || addr == 12'hC08) begin
      if (write) return;
      err   = 1'b0;
      rdata = pattern;
    end else if (addr == 12'hC0C) begin
      err = 1'b0;
    end else if (addr >= 12'hC40 && addr < 12'hD00 && addr[4:2] != 3'd7) begin
      if (write) return;
      err   = 1'b0;
      rdata = {16'h0, pattern[15:0]};
    end else if (addr >= 12'hD00 && addr < 12'hD60 && addr[3:2] != 2'd3) begin
      err = 1'b0;
      if (write) inj[addr] = wdata;
      else rdata = inj.exists(addr) ? inj[addr] : 32'h0;
    end
  endfunction

endclass
