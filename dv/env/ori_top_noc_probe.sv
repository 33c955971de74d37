// ori_top_noc_probe: bound into ori_noc by the top-level bench (tb_top.sv). Watches, in the
// NoC clock, the links from the routers into every NI flit port (ep_ej_fwd), the links from
// every NI flit port into its router (ep_inj_fwd) and the NI event pulses (ni_evt), and reports
// to the coverage collector of the running test (ori_top_env_pkg::g_cov): every head flit
// arriving at an endpoint (endpoint, VC, SrcID, request type bit), every head flit leaving an
// endpoint (endpoint, VC), every MI timeout and every SI sub_timeout pulse, each with its NoC
// cycle. Observation only: nothing here drives the design or serves as an expected value.
module ori_top_noc_probe #(
    parameter ori_pkg::cfg_t Cfg        = ori_cfg_pkg::EdgeCfg,
    parameter type           link_fwd_t = logic,
    parameter int unsigned   NumEp      = ori_pkg::num_ep(Cfg)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input link_fwd_t        [NumEp-1:0] ep_ej_fwd_i,
    input link_fwd_t        [NumEp-1:0] ep_inj_fwd_i,
    input ori_pkg::ni_evt_t [NumEp-1:0] ni_evt_i
);

  int unsigned cycle;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (ori_top_env_pkg::g_cov != null) begin
        for (int e = 0; e < int'(NumEp); e++) begin
          if (ni_evt_i[e].timeout) ori_top_env_pkg::g_cov.on_timeout(e, cycle);
          if (ni_evt_i[e].sub_timeout) ori_top_env_pkg::g_cov.on_sub_timeout(e, cycle);
          for (int v = 0; v < int'(ori_pkg::NumClasses); v++) begin
            if (ep_ej_fwd_i[e].valid[v] && ep_ej_fwd_i[e].flit.hdr.head) begin
              ori_top_env_pkg::g_cov.on_ej_head(e, v, int'(ep_ej_fwd_i[e].flit.hdr.src),
                                                ep_ej_fwd_i[e].flit.payload[0], cycle);
            end
            if (ep_inj_fwd_i[e].valid[v] && ep_inj_fwd_i[e].flit.hdr.head) begin
              ori_top_env_pkg::g_cov.on_inj_head(e, v, cycle);
            end
          end
        end
      end
    end
  end

endmodule
