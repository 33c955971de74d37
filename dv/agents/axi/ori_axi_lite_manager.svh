// ori_axi_lite_manager: AXI4-Lite manager agent. As ori_axi_manager, with every transaction
// a single beat of the full bus width (AxLEN 0, AxSIZE log2 of the bus bytes, INCR) and ID 0;
// responses return in order. Strobes are random when partial strobes are drawn.
class ori_axi_lite_manager extends ori_axi_manager;

  function new(string name, virtual ori_axi_if vif, int unsigned addr_w, int unsigned data_w,
               int unsigned user_w);
    super.new(name, vif, addr_w, data_w, 1, user_w);
    id_max = 0;
  endfunction

  virtual function ori_axi_item rand_burst(bit is_write);
    ori_axi_item it;
    it          = new();
    it.is_write = is_write;
    it.id       = '0;
    it.len      = 8'd0;
    it.size     = 3'(max_size());
    it.burst    = ori_pkg::AxiBurstIncr;
    it.prot     = 3'($urandom());
    it.addr     = pick_addr() & ((64'(1) << addr_w) - 1) & ~64'(strb_w() - 1);
    if (is_write) fill_beats(it, $urandom_range(99) < partial_pct);
    return it;
  endfunction

endclass
