// ori_top_apb_port: the register access of the C driver's stepped DPI way
// (ori_drv_dpi_pkg::ori_drv_apb_port), implemented with the APB agent: every register access
// of the driver is one APB4 transfer at its byte offset. A PSLVERR on a global register is
// reported and counted as an error. A PSLVERR of the node register window (0x20000 - 0x3FFFF,
// register specification, "Node register window") is the block's answer to a failed node
// access: the driver learns of it from NODE_ERR and returns an error code, which its caller
// checks; here it is only counted (window_slverrs). window_accesses and window_cycles count
// the window transfers and their PREADY-low cycles (ori_apb_manager::last_wait, APB clock).
class ori_top_apb_port extends ori_drv_apb_port;

  localparam int unsigned WindowBase = 'h2_0000;
  localparam int unsigned WindowEnd = 'h4_0000;

  ori_apb_manager apb;
  int unsigned    accesses;
  int unsigned    slverrs;
  int unsigned    window_accesses;
  int unsigned    window_slverrs;
  longint unsigned window_cycles;

  function new(ori_apb_manager apb);
    this.apb        = apb;
    accesses        = 0;
    slverrs         = 0;
    window_accesses = 0;
    window_slverrs  = 0;
    window_cycles   = 0;
  endfunction

  function bit in_window(int addr);
    return 32'(addr) >= 32'(WindowBase) && 32'(addr) < 32'(WindowEnd);
  endfunction

  function void note(int addr, bit slverr, string what);
    accesses++;
    if (in_window(addr)) begin
      window_accesses++;
      window_cycles += apb.last_wait;
      if (slverr) window_slverrs++;
    end else if (slverr) begin
      $error("driver APB %s 0x%05h answered PSLVERR", what, addr);
      slverrs++;
    end
  endfunction

  virtual task read(input int addr, output int data);
    bit [31:0] rdata;
    bit        slverr;
    apb.read(32'(addr), rdata, slverr);
    note(addr, slverr, "read");
    data = int'(rdata);
  endtask

  virtual task write(input int addr, input int data);
    bit slverr;
    apb.write(32'(addr), 32'(data), slverr);
    note(addr, slverr, "write");
  endtask

endclass
