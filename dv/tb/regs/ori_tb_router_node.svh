// ori_tb_router_node: the router's node registers (router specification, "Node registers")
// for an up-down router of num_routers routers: route-table entry (dst, phase) at
// RouteTblBase + 4 * (2 * dst + phase). Write: wdata[3:0] = {valid, port} stored with its even
// parity, inverted when wdata[RouteTblInjBit] is set. Read: rdata[3:0] the entry, rdata[4] the
// stored parity, rdata[5] set when the entry fails its parity check. Any other address: err, no
// effect. With updown = 0 (a dimension-order router) every address answers err. The initial
// entries are a pattern of the stop index (the chain bench only checks transport).
// An address below 0x400 or from 0x800 up reaching this node is a decode error of the stop.
class ori_tb_router_node extends ori_tb_node_model;

  int unsigned       num_routers;
  bit                updown;
  bit          [3:0] entry       [];
  bit                parity      [];

  function new(string name, virtual ori_tb_node_if vif, bit present, int unsigned stop_id,
               int unsigned num_routers_val, bit updown_val);
    super.new(name, vif, present);
    this.num_routers = num_routers_val;
    this.updown      = updown_val;
    entry            = new[2 * num_routers_val];
    parity           = new[2 * num_routers_val];
    for (int unsigned i = 0; i < 2 * num_routers_val; i++) begin
      entry[i]  = 4'((stop_id * 7 + i * 3) % 16);
      parity[i] = ^entry[i];
    end
  endfunction

  virtual function void access (input bit write, input bit [ori_pkg::NodeAddrW-1:0] addr,
                                input bit [ori_pkg::NodeDataW-1:0] wdata,
                                output bit [ori_pkg::NodeDataW-1:0] rdata, output bit err);
    int unsigned idx;
    rdata = '0;
    err   = 1'b1;
    if (addr < ori_pkg::RouteTblBase || addr >= 12'h800) begin
      $error("%s: router node got offset 0x%03h", name, addr);
      errors++;
      return;
    end
    idx = (int'(addr) - int'(ori_pkg::RouteTblBase)) >> 2;
    if (!updown || addr[1:0] != 2'b00 || idx >= 2 * num_routers) return;
    err = 1'b0;
    if (write) begin
      entry[idx]  = wdata[3:0];
      parity[idx] = (^wdata[3:0]) ^ wdata[ori_pkg::RouteTblInjBit];
    end else begin
      rdata[3:0] = entry[idx];
      rdata[4]   = parity[idx];
      rdata[5]   = parity[idx] != (^entry[idx]);
    end
  endfunction

endclass
