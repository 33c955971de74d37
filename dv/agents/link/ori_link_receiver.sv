// ori_link_receiver: downstream end of a link, modelling one VC buffer of depth flits per VC.
//   new(vif, port, depth)      depth: the buffer depth the sender's counters start at
//   set_delay(min, max)        each flit stays in its buffer a random min..max cycles after it
//                              arrives (and after the flit before it left): backpressure
//   run()                      fork it once; one step per rising clock edge
//   empty(), credits_returned() buffers empty / every received flit has returned its credit
// Per edge: the flit visible in the previous cycle is taken into its VC buffer (valid must be
// one-hot0 and the buffer must have space: else an error, the sender broke flow control) and
// reported to the callbacks with that cycle; then per VC the front flit leaves when its delay
// has passed, and its credit is driven for the next cycle (one per VC per cycle). A zero delay
// returns the credit in the cycle after arrival, as a receiver that forwards at once.
// While rst_ni is low the buffers are emptied and no credit is driven.
class ori_link_receiver;
  virtual ori_link_if vif;
  int unsigned        port;
  int unsigned        depth;
  int unsigned        min_delay;
  int unsigned        max_delay;
  ori_link_item       buffer           [ori_tb_flit_pkg::NumVc] [$];
  longint unsigned    leave_at         [ori_tb_flit_pkg::NumVc] [$];
  ori_link_cb         cbs              [                     $];
  longint unsigned    received_flits;
  longint unsigned    returned_credits;
  int                 errors;

  function new(virtual ori_link_if link_vif, int unsigned link_port, int unsigned buf_depth);
    this.vif       = link_vif;
    this.port      = link_port;
    this.depth     = buf_depth;
    this.min_delay = 0;
    this.max_delay = 0;
    this.errors    = 0;
    clear();
  endfunction

  function void add_cb(ori_link_cb cb);
    cbs.push_back(cb);
  endfunction

  function void set_delay(int unsigned min_cycles, int unsigned max_cycles);
    this.min_delay = min_cycles;
    this.max_delay = (max_cycles < min_cycles) ? min_cycles : max_cycles;
  endfunction

  function void clear();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      buffer[v].delete();
      leave_at[v].delete();
    end
    received_flits   = 0;
    returned_credits = 0;
  endfunction

  function bit empty();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) if (buffer[v].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function bit credits_returned();
    return empty() && (received_flits == returned_credits);
  endfunction

  task run();
    vif.credit <= '0;
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  function void step();
    logic            [ori_tb_flit_pkg::NumVc-1:0] valid;
    logic            [ori_tb_flit_pkg::NumVc-1:0] credit;
    ori_link_item                                 it;
    longint unsigned                              ready;
    if (vif.rst_ni !== 1'b1) begin
      clear();
      vif.credit <= '0;
      return;
    end
    valid  = vif.valid;
    credit = '0;
    if ($isunknown(valid) || !$onehot0(valid)) begin
      $error("link receiver port %0d: valid %b not one-hot0 in cycle %0d", port, valid, vif.cycle);
      errors++;
    end else if (valid != '0) begin
      for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
        if (valid[v]) begin
          it       = new(v, vif.flit);
          it.cycle = vif.cycle;
          it.port  = port;
          if (buffer[v].size() >= depth) begin
            $error("link receiver port %0d VC %0d cycle %0d: flit without credit (buffer full)",
                   port, v, vif.cycle);
            errors++;
          end else begin
            ready = vif.cycle + 1 + longint'($urandom_range(max_delay, min_delay));
            if (leave_at[v].size() != 0 && leave_at[v][$] >= ready) ready = leave_at[v][$] + 1;
            buffer[v].push_back(it);
            leave_at[v].push_back(ready);
            received_flits++;
          end
          foreach (cbs[i]) cbs[i].on_flit(port, it);
        end
      end
    end
    // A flit that arrived in cycle c with zero delay leaves at c + 1: its credit is visible
    // in cycle c + 1.
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      if (buffer[v].size() != 0 && leave_at[v][0] <= vif.cycle + 1) begin
        void'(buffer[v].pop_front());
        void'(leave_at[v].pop_front());
        credit[v] = 1'b1;
        returned_credits++;
      end
    end
    vif.credit <= credit;
  endfunction

endclass
