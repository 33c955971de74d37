// ori_tb_ni_node: the MI's node registers (AXI network interface specification, "Address
// decode"): region i at 16 * i, +0 base, +4 limit, +8 {enable[31], dest[4:0]}, 16 regions.
// A write of a destination beyond the router count answers err and is not applied. This model
// answers err for +12, for offsets 0x100 - 0x3FF and for unaligned offsets (choices of the
// model; the chain bench only checks that the stop carries what the node answers).
// An offset from 0x400 up reaching this node is a decode error of the stop.
class ori_tb_ni_node extends ori_tb_node_model;

  int unsigned        num_routers;
  bit          [31:0] base        [ori_pkg::NumAddrRegions];
  bit          [31:0] limit       [ori_pkg::NumAddrRegions];
  bit                 en          [ori_pkg::NumAddrRegions];
  bit          [ 4:0] dest        [ori_pkg::NumAddrRegions];

  function new(string name, virtual ori_tb_node_if vif, bit present, int unsigned stop_id,
               int unsigned num_routers_val);
    super.new(name, vif, present);
    this.num_routers = num_routers_val;
    for (int unsigned i = 0; i < ori_pkg::NumAddrRegions; i++) begin
      base[i]  = {4'(i), 4'(stop_id), 24'h0};
      limit[i] = {4'(i), 4'(stop_id), 24'hFFFFFF};
      en[i]    = i[0];
      dest[i]  = 5'((stop_id + i) % num_routers_val);
    end
  endfunction

  virtual function void access (input bit write, input bit [ori_pkg::NodeAddrW-1:0] addr,
                                input bit [ori_pkg::NodeDataW-1:0] wdata,
                                output bit [ori_pkg::NodeDataW-1:0] rdata, output bit err);
    int unsigned region;
    rdata = '0;
    err   = 1'b1;
    if (addr >= 12'h400) begin
      $error("%s: NI node got offset 0x%03h", name, addr);
      errors++;
      return;
    end
    if (addr >= 12'h100 || addr[1:0] != 2'b00 || addr[3:2] == 2'd3) return;
    region = int'(addr[7:4]);
    err    = 1'b0;
    unique case (addr[3:2])
      2'd0: begin
        if (write) base[region] = wdata;
        else rdata = base[region];
      end
      2'd1: begin
        if (write) limit[region] = wdata;
        else rdata = limit[region];
      end
      default: begin
        if (write) begin
          if (int'(wdata[4:0]) >= num_routers) begin
            err = 1'b1;
          end else begin
            en[region]   = wdata[31];
            dest[region] = wdata[4:0];
          end
        end else begin
          rdata = {en[region], 26'h0, dest[region]};
        end
      end
    endcase
  endfunction

endclass
