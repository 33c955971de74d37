// ori_tb_chain_sw: status-chain accesses as software makes them, through the global registers
// over an APB manager (register specification, "Global registers"):
//   start(node, addr, write, wdata)  CHAIN_ADDR, CHAIN_WDATA (writes only), CHAIN_CMD go
//   wait_idle(status)                polls CHAIN_STATUS until busy is low
//   access(...)                      start, wait_idle, CHAIN_RDATA for a read
// An APB error on any of these registers, a CHAIN_STATUS that stays busy for poll_limit
// reads, or an access that ends without done is counted in errors and reported.
class ori_tb_chain_sw;

  string          name;
  ori_apb_manager mgr;
  int unsigned    poll_limit  = 1000;
  int unsigned    errors;
  int unsigned    num_access;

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

  task start(int unsigned node, bit [11:0] addr, bit write, bit [31:0] wdata);
    write_reg(RegChainAddr, chain_addr_value(node, addr));
    if (write) write_reg(RegChainWdata, wdata);
    write_reg(RegChainCmd, {30'h0, write, 1'b1});
  endtask

  task wait_idle(output bit [31:0] status);
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(RegChainStatus, status);
      polls++;
    end while (status[StatusBusy] && polls < poll_limit);
    if (status[StatusBusy]) fail($sformatf("CHAIN_STATUS busy after %0d reads", polls));
  endtask

  task access (input int unsigned node, input bit [11:0] addr, input bit write,
               input bit [31:0] wdata, output bit [31:0] rdata, output bit err,
               output bit [31:0] status);
    start(node, addr, write, wdata);
    wait_idle(status);
    if (!status[StatusDone]) begin
      fail($sformatf(
           "access node %0d offset 0x%03h ended without done (status 0x%08h)", node, addr, status));
    end
    err   = status[StatusErr];
    rdata = '0;
    if (!write) read_reg(RegChainRdata, rdata);
    num_access++;
  endtask

endclass
