// ori_apb_if_adapter: drives a design's APB4 request struct (ORI_TYPEDEF_APB) from an
// ori_apb_if whose manager side is an ori_apb_manager, and returns the response struct to the
// interface. The address is cut to AddrW bits. Wires only, no latency.
module ori_apb_if_adapter #(
    parameter int unsigned AddrW     = 32,
    parameter type         apb_req_t = logic,
    parameter type         apb_rsp_t = logic
) (
    // Agent side
           ori_apb_if bus,
    // Design side
    output apb_req_t  apb_req_o,
    input  apb_rsp_t  apb_rsp_i
);

  assign apb_req_o.psel    = bus.psel;
  assign apb_req_o.penable = bus.penable;
  assign apb_req_o.pwrite  = bus.pwrite;
  assign apb_req_o.paddr   = bus.paddr[AddrW-1:0];
  assign apb_req_o.pwdata  = bus.pwdata;
  assign apb_req_o.pstrb   = bus.pstrb;
  assign apb_req_o.pprot   = bus.pprot;

  assign bus.pready        = apb_rsp_i.pready;
  assign bus.prdata        = apb_rsp_i.prdata;
  assign bus.pslverr       = apb_rsp_i.pslverr;

endmodule
