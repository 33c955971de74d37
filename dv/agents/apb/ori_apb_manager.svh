// ori_apb_manager: APB4 manager. One transfer at a time, called from a test thread:
//   write(addr, data, slverr)             full-word write (pstrb all ones)
//   write_strb(addr, data, strb, slverr)  write with byte strobes
//   read(addr, data, slverr)              read (pstrb zero, as APB4 requires)
//   idle(n)                               n cycles with psel low
// Each transfer starts with a random number of idle cycles in [idle_min, idle_max] (zero:
// back to back, the next setup phase in the cycle after the previous access phase ends).
// While psel is low the other request signals carry random values, so a subordinate that
// samples them outside a transfer is seen. A transfer whose pready stays low for more than
// max_wait access-phase cycles is reported with $error and ended as if pslverr were set.
// After each transfer: last_wait (wait states), last_cycle (vif.cycle of the completing
// access-phase cycle); totals in num_reads, num_writes, num_slverr, num_timeouts.
// The caller waits for reset to end (wait_reset) before the first transfer; a reset during a
// transfer is not handled.
class ori_apb_manager;

  string             name;
  virtual ori_apb_if vif;
  int unsigned       idle_min      = 0;
  int unsigned       idle_max      = 0;
  int unsigned       max_wait      = 1000;
  int unsigned       last_wait;
  int unsigned       last_cycle;
  int unsigned       num_reads;
  int unsigned       num_writes;
  int unsigned       num_slverr;
  int unsigned       num_timeouts;
  // Simulation time of the edge that ended the last transfer: a transfer that starts in the
  // same time step needs no alignment edge.
  local time         end_time;
  local bit          ended;

  function new(string name_val, virtual ori_apb_if vif_val);
    this.name    = name_val;
    this.vif     = vif_val;
    num_reads    = 0;
    num_writes   = 0;
    num_slverr   = 0;
    num_timeouts = 0;
    last_wait    = 0;
    last_cycle   = 0;
    ended        = 1'b0;
    end_time     = 0;
  endfunction

  // Request signals outside a transfer: psel and penable low, the rest random.
  function void drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'($urandom());
    vif.paddr   <= $urandom();
    vif.pwdata  <= $urandom();
    vif.pstrb   <= 4'($urandom());
    vif.pprot   <= 3'($urandom());
  endfunction

  task wait_reset();
    drive_idle();
    @(posedge vif.clk_i);
    while (!vif.rst_ni) @(posedge vif.clk_i);
    ended = 1'b0;
  endtask

  task idle(int unsigned cycles);
    if (!(ended && end_time == $time)) @(posedge vif.clk_i);
    drive_idle();
    repeat (cycles) @(posedge vif.clk_i);
    ended    = 1'b1;
    end_time = $time;
  endtask

  task transfer(input bit is_write, input bit [31:0] addr, input bit [31:0] wdata,
                input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    int unsigned gap;
    int unsigned waits;
    gap = $urandom_range(idle_max, idle_min);
    if (!(ended && end_time == $time)) @(posedge vif.clk_i);
    if (gap > 0) begin
      drive_idle();
      repeat (gap) @(posedge vif.clk_i);
    end
    // Setup phase
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= is_write;
    vif.paddr   <= addr;
    vif.pwdata  <= is_write ? wdata : 32'($urandom());
    vif.pstrb   <= is_write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom());
    @(posedge vif.clk_i);
    // Access phase, held until pready
    vif.penable <= 1'b1;
    @(posedge vif.clk_i);
    waits = 0;
    while (vif.pready !== 1'b1 && waits < max_wait) begin
      waits++;
      @(posedge vif.clk_i);
    end
    if (vif.pready !== 1'b1) begin
      $error("%s: no pready within %0d cycles (%s 0x%08h)", name, max_wait,
             is_write ? "write" : "read", addr);
      num_timeouts++;
      rdata  = '0;
      slverr = 1'b1;
    end else begin
      rdata  = vif.prdata;
      slverr = (vif.pslverr === 1'b1);
      if (vif.pslverr === 1'bx || (!is_write && $isunknown(vif.prdata))) begin
        $error("%s: unknown pslverr or prdata (%s 0x%08h)", name, is_write ? "write" : "read",
               addr);
      end
    end
    last_wait  = waits;
    last_cycle = vif.cycle;
    if (slverr) num_slverr++;
    if (is_write) num_writes++;
    else num_reads++;
    drive_idle();
    ended    = 1'b1;
    end_time = $time;
  endtask

  task write(input bit [31:0] addr, input bit [31:0] data, output bit slverr);
    bit [31:0] unused_rdata;
    transfer(1'b1, addr, data, 4'hF, unused_rdata, slverr);
  endtask

  task write_strb(input bit [31:0] addr, input bit [31:0] data, input bit [3:0] strb,
                  output bit slverr);
    bit [31:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task read(input bit [31:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endclass
