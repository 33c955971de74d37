// ori_si_sub: memory-backed AXI4 subordinate of the SI bench (ori_axi_subordinate) answering
// with the address-dependent responses of ori_si_resp_map.
class ori_si_sub extends ori_axi_subordinate;

  function new(string agent_name, virtual ori_axi_if axi_vif, int unsigned bus_addr_w,
               int unsigned bus_data_w, int unsigned bus_id_w, int unsigned bus_user_w);
    super.new(agent_name, axi_vif, bus_addr_w, bus_data_w, bus_id_w, bus_user_w);
  endfunction

  // Worst response over the words of the burst.
  virtual function bit [1:0] write_resp(ori_axi_item it);
    bit [ 1:0] resp;
    bit [63:0] a;
    resp = ori_pkg::AxiRespOkay;
    for (int unsigned n = 0; n <= served_len(it); n++) begin
      a    = ori_axi_burst::beat_addr(it.addr, served_len(it), served_size(it), it.burst, n);
      resp = ori_si_resp_map::worst(resp, ori_si_resp_map::w_resp(a & ~64'(strb_w() - 1)));
    end
    return resp;
  endfunction

  virtual function bit [1:0] read_resp(ori_axi_item it, int unsigned beat);
    bit [63:0] a;
    a = ori_axi_burst::beat_addr(it.addr, served_len(it), served_size(it), it.burst, beat);
    return ori_si_resp_map::r_resp(a & ~64'(strb_w() - 1));
  endfunction

endclass
