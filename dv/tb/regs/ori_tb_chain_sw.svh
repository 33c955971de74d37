// ori_tb_chain_sw: status-chain accesses as software makes them, through the node register
// window of the register block over an APB manager (register specification, "Node register
// window"): one APB transfer at 0x20000 + 0x1000 * node + offset is one chain access.
//   access(node, addr, write, wdata, rdata, err, status)  the transfer; err is its PSLVERR;
//                       status is NODE_ERR read right after it (write 1 to clear, so every
//                       access starts from zero); after a failure NODE_ERR_ADDR must name this
//                       access ({write, node, offset}) and NODE_ERR reads zero after the clear
//   access_raw(...)     the transfer only (no NODE_ERR read), for timed steps
//   wait_cycles, last_cycle  PREADY-low cycles of the last window transfer and the cycle of
//                       its completing edge (ori_apb_manager's last_wait and last_cycle)
// An APB error on a global register, a NODE_ERR_ADDR that does not name the failed access or
// a NODE_ERR that stays set after its clear is counted in errors and reported.
class ori_tb_chain_sw;

  string          name;
  ori_apb_manager mgr;
  int unsigned    errors;
  int unsigned    num_access;
  int unsigned    wait_cycles;
  int unsigned    last_cycle;

  function new(string name_val, ori_apb_manager mgr_val);
    this.name  = name_val;
    this.mgr   = mgr_val;
    errors     = 0;
    num_access = 0;
  endfunction

  function void fail(string msg);
    $error("%s: %s", name, msg);
    errors++;
  endfunction

  task write_reg(bit [31:0] offset, bit [31:0] data);
    bit slverr;
    mgr.write(offset, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on a write of offset 0x%03h", offset));
  endtask

  task read_reg(bit [31:0] offset, output bit [31:0] data);
    bit slverr;
    mgr.read(offset, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on a read of offset 0x%03h", offset));
  endtask

  // The window transfer alone: err is PSLVERR.
  task access_raw(input int unsigned node, input bit [11:0] addr, input bit write,
                  input bit [31:0] wdata, output bit [31:0] rdata, output bit err);
    rdata = '0;
    if (write) mgr.write(window_addr(node, addr), wdata, err);
    else mgr.read(window_addr(node, addr), rdata, err);
    wait_cycles = mgr.last_wait;
    last_cycle  = mgr.last_cycle;
    num_access++;
  endtask

  task access (input int unsigned node, input bit [11:0] addr, input bit write,
               input bit [31:0] wdata, output bit [31:0] rdata, output bit err,
               output bit [31:0] status);
    bit          [31:0] ea;
    bit          [31:0] again;
    int unsigned        w;
    int unsigned        c;
    access_raw(node, addr, write, wdata, rdata, err);
    w = wait_cycles;
    c = last_cycle;
    read_reg(RegNodeErr, status);
    if (status != 0) begin
      read_reg(RegNodeErrAddr, ea);
      // The offset as the node saw it: paddr[1:0] select nothing.
      if (ea != node_err_addr_value(node, addr & 12'hFFC, write)) begin
        fail($sformatf(
             "NODE_ERR_ADDR 0x%08h after a failed %s of node %0d offset 0x%03h, expected 0x%08h",
             ea,
             write ? "write" : "read",
             node,
             addr,
             node_err_addr_value(
                 node, addr & 12'hFFC, write
             )
             ));
      end
      write_reg(RegNodeErr, status);
      read_reg(RegNodeErr, again);
      if (again != 0) fail($sformatf("NODE_ERR 0x%08h after writing back 0x%08h", again, status));
    end
    wait_cycles = w;
    last_cycle  = c;
  endtask

endclass
