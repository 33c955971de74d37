// ori_axi_if_rsp_adapter: carries a design's AXI request struct (from its AXI manager port,
// e.g. ori_ni_si) onto an ori_axi_if whose subordinate side is an agent
// (ori_axi_subordinate), and drives the response struct from the interface. Wires only.
// AddrW is kept for symmetry with ori_axi_if_req_adapter (its widths come from the casts).
`include "ori_axi_if_map.svh"

/* verilator lint_off UNUSEDPARAM */
module ori_axi_if_rsp_adapter #(
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 64,
    parameter int unsigned IdW       = 8,
    parameter int unsigned UserW     = 1,
    parameter type         axi_req_t = logic,
    parameter type         axi_rsp_t = logic
) (
    /* verilator lint_on UNUSEDPARAM */
    // Agent side
           ori_axi_if bus,
    // Design side
    input  axi_req_t  axi_req_i,
    output axi_rsp_t  axi_rsp_o
);

  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned PoisonW = (DataW + 63) / 64;

  `ORI_AXI_AX_TO_IF(axi_req_i, aw)
  assign bus.w_valid    = axi_req_i.w_valid;
  assign bus.w_data     = bus.MaxDataW'(axi_req_i.w.data);
  assign bus.w_strb     = bus.MaxStrbW'(axi_req_i.w.strb);
  assign bus.w_last     = axi_req_i.w.last;
  assign bus.w_user     = bus.MaxUserW'(axi_req_i.w.user);
  assign bus.w_poison   = bus.MaxPoisonW'(axi_req_i.w.poison);
  assign bus.w_datachk  = bus.MaxStrbW'(axi_req_i.w.datachk);
  assign bus.aw_addrchk = bus.MaxAddrChkW'(axi_req_i.aw.addrchk);
  assign bus.ar_addrchk = bus.MaxAddrChkW'(axi_req_i.ar.addrchk);
  assign bus.b_ready    = axi_req_i.b_ready;
  `ORI_AXI_AX_TO_IF(axi_req_i, ar)
  assign bus.r_ready         = axi_req_i.r_ready;

  assign axi_rsp_o.aw_ready  = bus.aw_ready;
  assign axi_rsp_o.w_ready   = bus.w_ready;
  assign axi_rsp_o.b_valid   = bus.b_valid;
  assign axi_rsp_o.b.id      = bus.b_id[IdW-1:0];
  assign axi_rsp_o.b.resp    = bus.b_resp;
  assign axi_rsp_o.b.user    = bus.b_user[UserW-1:0];
  assign axi_rsp_o.ar_ready  = bus.ar_ready;
  assign axi_rsp_o.r_valid   = bus.r_valid;
  assign axi_rsp_o.r.id      = bus.r_id[IdW-1:0];
  assign axi_rsp_o.r.data    = bus.r_data[DataW-1:0];
  assign axi_rsp_o.r.resp    = bus.r_resp;
  assign axi_rsp_o.r.last    = bus.r_last;
  assign axi_rsp_o.r.user    = bus.r_user[UserW-1:0];
  // AXI5 extension fields (an interface without the extensions ignores them)
  assign axi_rsp_o.r.poison  = bus.r_poison[PoisonW-1:0];
  assign axi_rsp_o.r.datachk = bus.r_datachk[StrbW-1:0];

endmodule
