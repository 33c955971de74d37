// ori_link_monitor: passive observer of a link. Per rising clock edge, out of reset, it
// reports the flit visible in the previous cycle (on_flit, one item per set valid bit) and the
// credits visible in that cycle (on_credit), and counts both. An unknown or not one-hot0 valid
// and an unknown credit are errors.
//   new(vif, port)  run()  flits[v], credits[v]: totals since the last reset
class ori_link_monitor;
  virtual ori_link_if vif;
  int unsigned        port;
  ori_link_cb         cbs    [                     $];
  longint unsigned    flits  [ori_tb_flit_pkg::NumVc];
  longint unsigned    credits[ori_tb_flit_pkg::NumVc];
  int                 errors;

  function new(virtual ori_link_if link_vif, int unsigned link_port);
    this.vif    = link_vif;
    this.port   = link_port;
    this.errors = 0;
    clear();
  endfunction

  function void add_cb(ori_link_cb cb);
    cbs.push_back(cb);
  endfunction

  function void clear();
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      flits[v]   = 0;
      credits[v] = 0;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  function void step();
    logic         [ori_tb_flit_pkg::NumVc-1:0] valid;
    logic         [ori_tb_flit_pkg::NumVc-1:0] credit;
    ori_link_item                              it;
    if (vif.rst_ni !== 1'b1) begin
      clear();
      return;
    end
    valid  = vif.valid;
    credit = vif.credit;
    if ($isunknown(valid) || !$onehot0(valid) || $isunknown(credit)) begin
      $error("link monitor port %0d: valid %b credit %b in cycle %0d", port, valid, credit,
             vif.cycle);
      errors++;
      return;
    end
    for (int v = 0; v < ori_tb_flit_pkg::NumVc; v++) begin
      if (valid[v]) begin
        it       = new(v, vif.flit);
        it.cycle = vif.cycle;
        it.port  = port;
        flits[v]++;
        foreach (cbs[i]) cbs[i].on_flit(port, it);
      end
      if (credit[v]) credits[v]++;
    end
    if (credit != '0) foreach (cbs[i]) cbs[i].on_credit(port, credit, vif.cycle);
  endfunction

endclass
