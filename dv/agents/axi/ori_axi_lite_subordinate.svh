// ori_axi_lite_subordinate: AXI4-Lite subordinate agent. As ori_axi_subordinate, serving every
// request as one beat of the full bus width at its address (AxLEN, AxSIZE and AxBURST, absent
// in AXI4-Lite, are ignored) and answering strictly in order (one ordering key); BID and RID
// echo the request's ID field, which AXI4-Lite does not carry.
class ori_axi_lite_subordinate extends ori_axi_subordinate;

  function new(string name, virtual ori_axi_if vif, int unsigned addr_w, int unsigned data_w,
               int unsigned user_w);
    super.new(name, vif, addr_w, data_w, 1, user_w);
  endfunction

  virtual function int id_key(ori_axi_item it);
    return 0;
  endfunction

  virtual function int unsigned served_len(ori_axi_item it);
    return 0;
  endfunction

  virtual function int unsigned served_size(ori_axi_item it);
    return $clog2(data_w / 8);
  endfunction

endclass
