// ori_top_port: one AXI port of the top-level bench: the agent interface (ori_axi_if), the
// adapter between it and the configuration's request and response structs, and an
// ori_axi_checker on the interface. IsMi = 1: a manager agent drives the fabric's MI
// (req_o/rsp_i are used, req_i/rsp_o ignored); IsMi = 0: a subordinate agent answers the
// fabric's SI (req_i/rsp_o used). At an MI the burst rules are off, since the managers send
// illegal bursts on purpose; an AXI4-Lite SI splits each burst into single transfers with
// ID 0, so up to 16 bursts of 16 beats are tracked per ID there. The interface is published
// to ori_top_env_pkg (g_mi_vif or g_si_vif at index Idx) for the test's configuration object.
// No latency of its own.
module ori_top_port #(
    parameter bit          IsMi      = 1'b1,
    parameter bit          Lite      = 1'b0,
    parameter int unsigned Idx       = 0,
    parameter int unsigned AddrW     = 32,
    parameter int unsigned DataW     = 64,
    parameter int unsigned IdW       = 8,
    parameter int unsigned UserW     = 1,
    parameter type         axi_req_t = logic,
    parameter type         axi_rsp_t = logic
) (
    // Endpoint clock and reset
    input  logic     clk_i,
    input  logic     rst_ni,
    // Fabric side of an MI: request to the fabric, response from it
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i,
    // Fabric side of an SI: request from the fabric, response to it
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  localparam int unsigned StrbW = DataW / 8;

  ori_axi_if u_if (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  if (IsMi) begin : g_mi
    ori_axi_if_req_adapter #(
        .AddrW    (AddrW),
        .DataW    (DataW),
        .IdW      (IdW),
        .UserW    (UserW),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_adapter (
        .bus      (u_if),
        .axi_req_o(req_o),
        .axi_rsp_i(rsp_i)
    );
    assign rsp_o = '0;
    initial ori_top_env_pkg::g_mi_vif[Idx] = u_if;
  end else begin : g_si
    ori_axi_if_rsp_adapter #(
        .AddrW    (AddrW),
        .DataW    (DataW),
        .IdW      (IdW),
        .UserW    (UserW),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_adapter (
        .bus      (u_if),
        .axi_req_i(req_i),
        .axi_rsp_o(rsp_o)
    );
    assign req_o = '0;
    initial ori_top_env_pkg::g_si_vif[Idx] = u_if;
  end

  // Clock process of the port's agent and monitor (ori_top_env::start): at every rising edge
  // of the endpoint clock, the agent and then the monitor of this port take the edge. A module
  // process is woken by its own clock only; the same wait in the agents' classes, on the
  // virtual interface, would be re-checked at every edge of every clock of the bench.
  initial begin
    forever begin
      @(posedge clk_i);
      ori_top_env_pkg::port_edge(IsMi, Idx);
    end
  end

  ori_axi_checker #(
      .AddrW      (AddrW),
      .DataW      (DataW),
      .IdW        (IdW),
      .UserW      (UserW),
      .Lite       (Lite),
      .CheckBurst (!IsMi),
      .MaxOutPerId((!IsMi && Lite) ? 256 : 16)
  ) u_checker (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .aw_valid(u_if.aw_valid),
      .aw_ready(u_if.aw_ready),
      .aw_id   (u_if.aw_id[IdW-1:0]),
      .aw_addr (u_if.aw_addr[AddrW-1:0]),
      .aw_len  (u_if.aw_len),
      .aw_size (u_if.aw_size),
      .aw_burst(u_if.aw_burst),
      .aw_cache(u_if.aw_cache),
      .aw_prot (u_if.aw_prot),
      .aw_user (u_if.aw_user[UserW-1:0]),
      .w_valid (u_if.w_valid),
      .w_ready (u_if.w_ready),
      .w_data  (u_if.w_data[DataW-1:0]),
      .w_strb  (u_if.w_strb[StrbW-1:0]),
      .w_last  (u_if.w_last),
      .w_user  (u_if.w_user[UserW-1:0]),
      .b_valid (u_if.b_valid),
      .b_ready (u_if.b_ready),
      .b_id    (u_if.b_id[IdW-1:0]),
      .b_resp  (u_if.b_resp),
      .b_user  (u_if.b_user[UserW-1:0]),
      .ar_valid(u_if.ar_valid),
      .ar_ready(u_if.ar_ready),
      .ar_id   (u_if.ar_id[IdW-1:0]),
      .ar_addr (u_if.ar_addr[AddrW-1:0]),
      .ar_len  (u_if.ar_len),
      .ar_size (u_if.ar_size),
      .ar_burst(u_if.ar_burst),
      .ar_cache(u_if.ar_cache),
      .ar_prot (u_if.ar_prot),
      .ar_user (u_if.ar_user[UserW-1:0]),
      .r_valid (u_if.r_valid),
      .r_ready (u_if.r_ready),
      .r_id    (u_if.r_id[IdW-1:0]),
      .r_data  (u_if.r_data[DataW-1:0]),
      .r_resp  (u_if.r_resp),
      .r_last  (u_if.r_last),
      .r_user  (u_if.r_user[UserW-1:0])
  );

endmodule
