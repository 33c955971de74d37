// ori_axi_if_req_adapter: drives a configuration's AXI request struct from an ori_axi_if
// whose manager side is an agent (ori_axi_manager), and returns the response struct to the
// interface. For a design's AXI subordinate port (e.g. ori_ni_mi). Wires only, no latency.
`include "ori_axi_if_map.svh"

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
  localparam int unsigned PoisonW = (DataW + 63) / 64;
  localparam int unsigned AddrChkW = (AddrW + 7) / 8;

  `ORI_AXI_IF_TO_AX(axi_req_o, aw)
  assign axi_req_o.w_valid    = bus.w_valid;
  assign axi_req_o.w.data     = bus.w_data[DataW-1:0];
  assign axi_req_o.w.strb     = bus.w_strb[StrbW-1:0];
  assign axi_req_o.w.last     = bus.w_last;
  assign axi_req_o.w.user     = bus.w_user[UserW-1:0];
  // AXI5 extension fields (an interface without the extensions ignores them)
  assign axi_req_o.w.poison   = bus.w_poison[PoisonW-1:0];
  assign axi_req_o.w.datachk  = bus.w_datachk[StrbW-1:0];
  assign axi_req_o.aw.addrchk = bus.aw_addrchk[AddrChkW-1:0];
  assign axi_req_o.ar.addrchk = bus.ar_addrchk[AddrChkW-1:0];
  assign axi_req_o.b_ready    = bus.b_ready;
  `ORI_AXI_IF_TO_AX(axi_req_o, ar)
  assign axi_req_o.r_ready = bus.r_ready;

  assign bus.aw_ready      = axi_rsp_i.aw_ready;
  assign bus.w_ready       = axi_rsp_i.w_ready;
  assign bus.b_valid       = axi_rsp_i.b_valid;
  assign bus.b_id          = bus.MaxIdW'(axi_rsp_i.b.id);
  assign bus.b_resp        = axi_rsp_i.b.resp;
  assign bus.b_user        = bus.MaxUserW'(axi_rsp_i.b.user);
  assign bus.ar_ready      = axi_rsp_i.ar_ready;
  assign bus.r_valid       = axi_rsp_i.r_valid;
  assign bus.r_id          = bus.MaxIdW'(axi_rsp_i.r.id);
  assign bus.r_data        = bus.MaxDataW'(axi_rsp_i.r.data);
  assign bus.r_resp        = axi_rsp_i.r.resp;
  assign bus.r_last        = axi_rsp_i.r.last;
  assign bus.r_user        = bus.MaxUserW'(axi_rsp_i.r.user);
  assign bus.r_poison      = bus.MaxPoisonW'(axi_rsp_i.r.poison);
  assign bus.r_datachk     = bus.MaxStrbW'(axi_rsp_i.r.datachk);

endmodule
