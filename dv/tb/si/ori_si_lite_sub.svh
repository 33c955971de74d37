// ori_si_lite_sub: memory-backed AXI4-Lite subordinate of the SI bench
// (ori_axi_lite_subordinate) answering with the address-dependent responses of
// ori_si_resp_map; every transfer is one full-width beat at its address.
class ori_si_lite_sub extends ori_axi_lite_subordinate;

  function new(string agent_name, virtual ori_axi_if axi_vif, int unsigned bus_addr_w,
               int unsigned bus_data_w, int unsigned bus_user_w);
    super.new(agent_name, axi_vif, bus_addr_w, bus_data_w, bus_user_w);
  endfunction

  virtual function bit [1:0] write_resp(ori_axi_item it);
    return ori_si_resp_map::w_resp(it.addr & ~64'(strb_w() - 1));
  endfunction

  virtual function bit [1:0] read_resp(ori_axi_item it, int unsigned beat);
    return ori_si_resp_map::r_resp(it.addr & ~64'(strb_w() - 1));
  endfunction

endclass
