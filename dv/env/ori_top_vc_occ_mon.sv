// ori_top_vc_occ_mon: bound into every ori_router_vc_buf by the top-level bench
// (tb_top.sv). Reports each change of the buffer's fill level (level_q, 0 to Depth) to the
// coverage collector of the running test (ori_top_env_pkg::g_cov) with the router, input
// port and VC of the buffer, which it reads from its own instance path
// (...g_router[r]...g_in[p]...g_vc_buf[v]...). Observation only.
module ori_top_vc_occ_mon #(
    parameter int unsigned Depth = 6
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [7:0] level_i
);

  int         router;
  int         port;
  int         vc;
  logic [7:0] last_q;

  // Index after the first occurrence of key (e.g. "g_router[") in path; -1 when absent.
  function automatic int index_after(string path, string key);
    int n;
    int v;
    n = key.len();
    for (int i = 0; i + n <= path.len(); i++) begin
      if (path.substr(i, i + n - 1) == key) begin
        v = 0;
        for (int j = i + n; j < path.len(); j++) begin
          if (path.getc(j) < 8'd48 || path.getc(j) > 8'd57) break;
          v = v * 10 + int'(path.getc(j)) - 48;
        end
        return v;
      end
    end
    return -1;
  endfunction

  initial begin
    string path;
    path   = $sformatf("%m");
    router = index_after(path, "g_router[");
    port   = index_after(path, "g_in[");
    vc     = index_after(path, "g_vc_buf[");
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 8'hFF;
    end else begin
      last_q <= level_i;
      if (level_i != last_q && ori_top_env_pkg::g_cov != null && router >= 0) begin
        ori_top_env_pkg::g_cov.sample_occ(router, port, vc, int'(level_i), int'(Depth));
      end
    end
  end

endmodule
