// ori_top_apb_port: the register access of the C driver's stepped DPI way
// (ori_drv_dpi_pkg::ori_drv_apb_port), implemented with the APB agent: every register access
// of the driver is one APB4 transfer at its byte offset. A PSLVERR is reported and counted.
class ori_top_apb_port extends ori_drv_apb_port;

  ori_apb_manager apb;
  int unsigned    accesses;
  int unsigned    slverrs;

  function new(ori_apb_manager apb);
    this.apb = apb;
    accesses = 0;
    slverrs  = 0;
  endfunction

  virtual task read(input int addr, output int data);
    bit [31:0] rdata;
    bit        slverr;
    apb.read(32'(addr), rdata, slverr);
    accesses++;
    if (slverr) begin
      $error("driver APB read 0x%03h answered PSLVERR", addr);
      slverrs++;
    end
    data = int'(rdata);
  endtask

  virtual task write(input int addr, input int data);
    bit slverr;
    apb.write(32'(addr), 32'(data), slverr);
    accesses++;
    if (slverr) begin
      $error("driver APB write 0x%03h answered PSLVERR", addr);
      slverrs++;
    end
  endtask

endclass
