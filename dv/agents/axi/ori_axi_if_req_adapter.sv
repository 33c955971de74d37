// ori_axi_if_req_adapter: drives a configuration's AXI request struct from an ori_axi_if
// whose manager side is an agent (ori_axi_manager), and returns the response struct to the
// interface. For a design's AXI subordinate port (e.g. ori_ni_mi). Wires only, no latency.
module ori_axi_if_req_adapter #(
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 64,
    parameter int unsigned IdW       = 8,
    parameter int unsigned UserW     = 1,
    parameter type         axi_req_t = logic,
    parameter type         axi_rsp_t = logic
) (
    // Agent side
           ori_axi_if bus,
    // Design side
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i
);

  localparam int unsigned StrbW = DataW / 8;

  assign axi_req_o.aw_valid  = bus.aw_valid;
  assign axi_req_o.aw.id     = bus.aw_id[IdW-1:0];
  assign axi_req_o.aw.addr   = bus.aw_addr[AddrW-1:0];
  assign axi_req_o.aw.len    = bus.aw_len;
  assign axi_req_o.aw.size   = bus.aw_size;
  assign axi_req_o.aw.burst  = bus.aw_burst;
  assign axi_req_o.aw.lock   = bus.aw_lock;
  assign axi_req_o.aw.cache  = bus.aw_cache;
  assign axi_req_o.aw.prot   = bus.aw_prot;
  assign axi_req_o.aw.qos    = bus.aw_qos;
  assign axi_req_o.aw.region = bus.aw_region;
  assign axi_req_o.aw.user   = bus.aw_user[UserW-1:0];
  assign axi_req_o.w_valid   = bus.w_valid;
  assign axi_req_o.w.data    = bus.w_data[DataW-1:0];
  assign axi_req_o.w.strb    = bus.w_strb[StrbW-1:0];
  assign axi_req_o.w.last    = bus.w_last;
  assign axi_req_o.w.user    = bus.w_user[UserW-1:0];
  assign axi_req_o.b_ready   = bus.b_ready;
  assign axi_req_o.ar_valid  = bus.ar_valid;
  assign axi_req_o.ar.id     = bus.ar_id[IdW-1:0];
  assign axi_req_o.ar.addr   = bus.ar_addr[AddrW-1:0];
  assign axi_req_o.ar.len    = bus.ar_len;
  assign axi_req_o.ar.size   = bus.ar_size;
  assign axi_req_o.ar.burst  = bus.ar_burst;
  assign axi_req_o.ar.lock   = bus.ar_lock;
  assign axi_req_o.ar.cache  = bus.ar_cache;
  assign axi_req_o.ar.prot   = bus.ar_prot;
  assign axi_req_o.ar.qos    = bus.ar_qos;
  assign axi_req_o.ar.region = bus.ar_region;
  assign axi_req_o.ar.user   = bus.ar_user[UserW-1:0];
  assign axi_req_o.r_ready   = bus.r_ready;

  assign bus.aw_ready        = axi_rsp_i.aw_ready;
  assign bus.w_ready         = axi_rsp_i.w_ready;
  assign bus.b_valid         = axi_rsp_i.b_valid;
  assign bus.b_id            = bus.MaxIdW'(axi_rsp_i.b.id);
  assign bus.b_resp          = axi_rsp_i.b.resp;
  assign bus.b_user          = bus.MaxUserW'(axi_rsp_i.b.user);
  assign bus.ar_ready        = axi_rsp_i.ar_ready;
  assign bus.r_valid         = axi_rsp_i.r_valid;
  assign bus.r_id            = bus.MaxIdW'(axi_rsp_i.r.id);
  assign bus.r_data          = bus.MaxDataW'(axi_rsp_i.r.data);
  assign bus.r_resp          = axi_rsp_i.r.resp;
  assign bus.r_last          = axi_rsp_i.r.last;
  assign bus.r_user          = bus.MaxUserW'(axi_rsp_i.r.user);

endmodule
