// ori_ni_axi_check: ori_axi_checker on a configuration's AXI request and response structs
// (ORI_TYPEDEF_AXI), so that a bench checks an NI's AXI port with one instance. Parameters
// as ori_axi_checker's. Checks only, no outputs.
module ori_ni_axi_check #(
    parameter int unsigned AddrW       = 32,
    parameter int unsigned DataW       = 64,
    parameter int unsigned IdW         = 8,
    parameter int unsigned UserW       = 1,
    parameter bit          Lite        = 1'b0,
    parameter bit          CheckBurst  = 1'b1,
    parameter bit          CheckWlast  = 1'b1,
    parameter int unsigned MaxOutPerId = 16,
    parameter type         axi_req_t   = logic,
    parameter type         axi_rsp_t   = logic
) (
    input logic     clk_i,
    input logic     rst_ni,
    // The AXI port watched
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i
);

  ori_axi_checker #(
      .AddrW      (AddrW),
      .DataW      (DataW),
      .IdW        (IdW),
      .UserW      (UserW),
      .Lite       (Lite),
      .CheckBurst (CheckBurst),
      .CheckWlast (CheckWlast),
      .MaxOutPerId(MaxOutPerId)
  ) u_checker (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .aw_valid(axi_req_i.aw_valid),
      .aw_ready(axi_rsp_i.aw_ready),
      .aw_id   (axi_req_i.aw.id),
      .aw_addr (axi_req_i.aw.addr),
      .aw_len  (axi_req_i.aw.len),
      .aw_size (axi_req_i.aw.size),
      .aw_burst(axi_req_i.aw.burst),
      .aw_cache(axi_req_i.aw.cache),
      .aw_prot (axi_req_i.aw.prot),
      .aw_user (axi_req_i.aw.user),
      .w_valid (axi_req_i.w_valid),
      .w_ready (axi_rsp_i.w_ready),
      .w_data  (axi_req_i.w.data),
      .w_strb  (axi_req_i.w.strb),
      .w_last  (axi_req_i.w.last),
      .w_user  (axi_req_i.w.user),
      .b_valid (axi_rsp_i.b_valid),
      .b_ready (axi_req_i.b_ready),
      .b_id    (axi_rsp_i.b.id),
      .b_resp  (axi_rsp_i.b.resp),
      .b_user  (axi_rsp_i.b.user),
      .ar_valid(axi_req_i.ar_valid),
      .ar_ready(axi_rsp_i.ar_ready),
      .ar_id   (axi_req_i.ar.id),
      .ar_addr (axi_req_i.ar.addr),
      .ar_len  (axi_req_i.ar.len),
      .ar_size (axi_req_i.ar.size),
      .ar_burst(axi_req_i.ar.burst),
      .ar_cache(axi_req_i.ar.cache),
      .ar_prot (axi_req_i.ar.prot),
      .ar_user (axi_req_i.ar.user),
      .r_valid (axi_rsp_i.r_valid),
      .r_ready (axi_req_i.r_ready),
      .r_id    (axi_rsp_i.r.id),
      .r_data  (axi_rsp_i.r.data),
      .r_resp  (axi_rsp_i.r.resp),
      .r_last  (axi_rsp_i.r.last),
      .r_user  (axi_rsp_i.r.user)
  );

endmodule
