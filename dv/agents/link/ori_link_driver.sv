// ori_link_driver: upstream end of a link (the sender's output register and credit counters).
//   new(vif, port, depth)  depth: the receiver's buffer depth per VC (initial credits)
//   push(it)               queue a flit on VC it.vc; push a packet's flits consecutively on a
//                          VC (head ... tail) to keep it contiguous on that VC (wormhole)
//   idle_pct               percentage of cycles that send nothing although a flit could go
//   run()                  fork it once; one step per rising clock edge
//   idle(), credits_full() nothing queued / every VC counter back at depth
// Per edge: returned credits (vif.credit, visible in the previous cycle) are added first and
// can be used at once (zero bubble); then one VC is picked at random among those with a queued
// flit and a credit, and its flit (on_wire() = flit ^ flip_mask) is driven with its one-hot valid,
// visible from this edge. A credit beyond depth, or an unknown credit, is an error.
// While rst_ni is low the queues are emptied, counters return to depth and valid is zero.
class ori_link_driver;
  virtual ori_link_if vif;
  int unsigned        port;
  int unsigned        depth;
  int unsigned        idle_pct;
  int                 credits          [ori_tb_flit_pkg::NumVc];
  ori_link_item       queue            [ori_tb_flit_pkg::NumVc] [$];
  ori_link_cb         cbs              [                     $];
  longint unsigned    sent_flits;
  longint unsigned    returned_credits;
  int                 errors;

  function new(virtual ori_link_if link_vif, int unsigned link_port, int unsigned rx_depth);
    this.vif      = link_vif;
    this.port     = link_port;
    this.depth    = rx_depth;
    this.idle_pct = 0;
    this.errors   = 0;
    clear();
  endfunction

  function void add_cb(ori_link_cb cb);
    cbs.push_back(cb);
  endfunction

  function void push(ori_link_item it);
    queue[it.vc].push_back(it);
  endfunction

  function void clear();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      queue[v].delete();
      credits[v] = int'(depth);
    end
    sent_flits       = 0;
    returned_credits = 0;
  endfunction

  function bit idle();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) if (queue[v].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function bit credits_full();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) if (credits[v] != int'(depth)) return 1'b0;
    return 1'b1;
  endfunction

  function int queued();
    int n;
    n = 0;
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) n += queue[v].size();
    return n;
  endfunction

  task run();
    vif.valid <= '0;
    vif.flit  <= '0;
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  function void step();
    logic         [ori_tb_flit_pkg::NumVc-1:0] credit;
    int                                        cand   [$];
    int                                        v;
    ori_link_item                              it;
    if (vif.rst_ni !== 1'b1) begin
      clear();
      vif.valid <= '0;
      return;
    end
    credit = vif.credit;
    if ($isunknown(credit)) begin
      $error("link driver port %0d: unknown credit %b in cycle %0d", port, credit, vif.cycle);
      errors++;
      credit = '0;
    end
    if (credit != '0) foreach (cbs[i]) cbs[i].on_credit(port, credit, vif.cycle);
    for (int c = 0; c < ori_tb_flit_pkg::NumVc; c++) begin
      if (credit[c]) begin
        credits[c]++;
        returned_credits++;
        if (credits[c] > int'(depth)) begin
          $error("link driver port %0d VC %0d: credit beyond depth %0d in cycle %0d", port, c,
                 depth, vif.cycle);
          errors++;
          credits[c] = int'(depth);
        end
      end
    end
    for (int c = 0; c < ori_tb_flit_pkg::NumVc; c++) begin
      if (queue[c].size() != 0 && credits[c] > 0) cand.push_back(c);
    end
    if (cand.size() == 0 || ($urandom_range(99) < idle_pct)) begin
      vif.valid <= '0;
      return;
    end
    v  = cand[$urandom_range(cand.size()-1)];
    it = queue[v].pop_front();
    credits[v]--;
    sent_flits++;
    it.cycle = vif.cycle + 1;
    it.port  = port;
    vif.flit  <= it.on_wire();
    vif.valid <= ori_tb_flit_pkg::NumVc'(1) << v;
    foreach (cbs[i]) cbs[i].on_flit(port, it);
  endfunction

endclass
