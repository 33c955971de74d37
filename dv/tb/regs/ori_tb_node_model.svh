// ori_tb_node_model: a node register port model (router or NI side of a chain stop), the base
// class of ori_tb_router_node and ori_tb_ni_node. On a req pulse it performs the access at
// once (access(), written by the subclass from the node's specification) and acknowledges
// with a one-cycle ack after a latency drawn from [lat_min, lat_max] (1: ack in the cycle
// after req). Per-address overrides: never_addr (no ack until release_ack()), slow_lat (a
// fixed latency), slow_next (a fixed latency for the next access only), fresh_addr (every
// read returns a new random value, different from the previous read of that address, so two
// reads of one register can be told apart on the chain), watch mode (the ack is given in the
// cycle that a word forwarded by the previous stop arrives at this stop: watch_vif is the link
// into the previous stop, watch_node its index). While ack is low, err and rdata carry random
// values.
// Checks: no req while an access is open, no unknown request fields, req only at a present
// node (present = 0: the stop must never address it).
// Every access is logged in log_q with its request and ack cycles.
class ori_tb_node_model;

  string name;
  virtual ori_tb_node_if vif;
  bit present;
  int unsigned lat_min = 1;
  int unsigned lat_max = 1;
  bit never_addr[bit [ori_pkg::NodeAddrW-1:0]];
  int unsigned slow_lat[bit [ori_pkg::NodeAddrW-1:0]];
  int unsigned slow_next[bit [ori_pkg::NodeAddrW-1:0]];
  bit [ori_pkg::NodeDataW-1:0] fresh_addr[bit [ori_pkg::NodeAddrW-1:0]];
  bit watch_addr[bit [ori_pkg::NodeAddrW-1:0]];
  virtual ori_tb_chain_if watch_vif;
  int unsigned watch_node;
  ori_tb_node_access_t log_q[$];
  int unsigned errors;
  int unsigned num_acks;
  // Open access
  local bit open;
  local bit open_never;
  local bit open_watch;
  local int unsigned countdown;
  local bit release_pending;

  function new(string name_val, virtual ori_tb_node_if vif_val, bit present_val);
    this.name    = name_val;
    this.vif     = vif_val;
    this.present = present_val;
    errors       = 0;
    num_acks     = 0;
    open         = 1'b0;
  endfunction

  // The node's register behaviour: performs the access, returns read data and err.
  virtual function void access (input bit write, input bit [ori_pkg::NodeAddrW-1:0] addr,
                                input bit [ori_pkg::NodeDataW-1:0] wdata,
                                output bit [ori_pkg::NodeDataW-1:0] rdata, output bit err);
    rdata = '0;
    err   = 1'b1;
  endfunction

  // The open access (a never_addr one or any other) is acknowledged at the next edge.
  function void release_ack();
    release_pending = 1'b1;
  endfunction

  function bit is_open();
    return open;
  endfunction

  function void drive_rsp_idle();
    vif.rsp.ack   <= 1'b0;
    vif.rsp.err   <= present ? 1'($urandom()) : 1'b0;
    vif.rsp.rdata <= present ? $urandom() : '0;
  endfunction

  function void fire();
    ori_tb_node_access_t acc;
    acc           = log_q[$];
    acc.ack_cycle = vif.cycle + 1;
    log_q[$]      = acc;
    vif.rsp.ack   <= 1'b1;
    vif.rsp.err   <= acc.err;
    vif.rsp.rdata <= acc.rdata;
    open = 1'b0;
    num_acks++;
  endfunction

  function void on_req();
    ori_tb_node_access_t acc;
    int unsigned         lat;
    if ($isunknown(vif.req)) begin
      $error("%s: request with unknown fields at cycle %0d", name, vif.cycle);
      errors++;
    end
    if (!present) begin
      $error("%s: req at an absent node at cycle %0d (addr 0x%03h)", name, vif.cycle, vif.req.addr);
      errors++;
    end
    if (open) begin
      $error("%s: req while an access is open at cycle %0d", name, vif.cycle);
      errors++;
    end
    acc.write     = vif.req.write;
    acc.addr      = vif.req.addr;
    acc.wdata     = vif.req.wdata;
    acc.req_cycle = vif.cycle;
    acc.ack_cycle = 0;
    access (acc.write, acc.addr, acc.wdata, acc.rdata, acc.err);
    if (!acc.write && !acc.err && fresh_addr.exists(acc.addr)) begin
      do acc.rdata = $urandom(); while (acc.rdata == fresh_addr[acc.addr]);
      fresh_addr[acc.addr] = acc.rdata;
    end
    log_q.push_back(acc);
    lat = $urandom_range(lat_max, lat_min);
    if (slow_lat.exists(acc.addr)) lat = slow_lat[acc.addr];
    if (slow_next.exists(acc.addr)) begin
      lat = slow_next[acc.addr];
      slow_next.delete(acc.addr);
    end
    open            = 1'b1;
    open_never      = never_addr.exists(acc.addr);
    open_watch      = watch_addr.exists(acc.addr);
    countdown       = lat - 1;
    release_pending = 1'b0;
  endfunction

  // The word on the watched link in the cycle that this edge ends is forwarded by the
  // previous stop and arrives here in the next cycle, together with the ack driven now.
  function bit watch_hit();
    ori_pkg::chain_t w;
    if (watch_vif == null) return 1'b0;
    w = watch_vif.word;
    return w.valid && (w.rsp || (int'(w.node) != int'(watch_node)));
  endfunction

  task run();
    vif.rsp <= '0;
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        open = 1'b0;
        vif.rsp <= '0;
        continue;
      end
      drive_rsp_idle();
      if (vif.req.req === 1'b1) on_req();
      else if (vif.req.req !== 1'b0) begin
        $error("%s: unknown req at cycle %0d", name, vif.cycle);
        errors++;
      end
      if (open) begin
        if (release_pending) begin
          release_pending = 1'b0;
          fire();
        end else if (open_watch) begin
          if (watch_hit()) fire();
        end else if (!open_never) begin
          if (countdown == 0) fire();
          else countdown--;
        end
      end
    end
  endtask

endclass
