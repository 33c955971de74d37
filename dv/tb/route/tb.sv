// tb (route unit): ori_router_route of the edge-compute torus (ori_cfg_pkg::EdgeTorusCfg, XY)
// and of the same torus with YX order, one instance per input port, against the reference
// model (ori_model_route, configurations 4 and 5 of the model document) for every router
// position (the coordinate straps are inputs, driven here), every input port and every value
// of the destination: output port, or a route error where the model gives -1. For every
// (position, input port, destination, input physical VC) the VC step ori_pkg::out_vc, which
// the input unit's output-VC table is built from, is compared with the model's sub-VC step
// (ori_model_out_subvc) and class (kept). Prints TEST PASSED with the count of checks.
module tb;

  localparam int unsigned NumPorts = ori_pkg::NumPorts;
  localparam int unsigned NumOrders = 2;
  localparam int unsigned CoordW = ori_pkg::MaxNodeW;

  function automatic ori_pkg::cfg_t order_cfg(input int unsigned order);
    ori_pkg::cfg_t cfg;
    cfg = ori_cfg_pkg::EdgeTorusCfg;
    if (order == 1) cfg.routing = ori_pkg::RouteYx;
    return cfg;
  endfunction

  localparam ori_pkg::cfg_t CfgXy = order_cfg(0);
  localparam int unsigned NumRouters = ori_pkg::num_routers(CfgXy);
  localparam int unsigned NodeW = ori_pkg::node_w(CfgXy);
  localparam int unsigned NumVc = ori_pkg::num_vc(CfgXy);

  logic [   CoordW-1:0]                             my_x;
  logic [   CoordW-1:0]                             my_y;
  logic [    NodeW-1:0]                             dst;
  logic [NumOrders-1:0][NumPorts-1:0][NumPorts-1:0] port;
  logic [NumOrders-1:0][NumPorts-1:0]               err;

  for (genvar o = 0; o < NumOrders; o++) begin : g_order
    localparam ori_pkg::cfg_t Cfg = order_cfg(o);
    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      ori_router_route #(
          .Cfg   (Cfg),
          .PortEn(ori_pkg::port_en(Cfg, 0)),
          .InPort(ori_pkg::port_e'(i))
      ) u_route (
          .dst_i      (dst),
          .my_x_i     (my_x),
          .my_y_i     (my_y),
          .phase_i    (ori_pkg::PhaseUp),
          .tbl_entry_i('0),
          .tbl_par_i  ('0),
          .port_o     (port[o][i]),
          .err_o      (err[o][i])
      );
    end
  end

  initial begin
    int unsigned checks;
    int unsigned errors;
    checks = 0;
    errors = 0;
    if (ori_model_dpi_pkg::ori_model_num_routers(
            4
        ) != int'(NumRouters) || ori_model_dpi_pkg::ori_model_subvcs(
            4
        ) != int'(CfgXy.vc_per_class) || ori_pkg::port_en(
            CfgXy, 0
        ) != '1) begin
      $error("torus of the model and of the configuration differ");
      errors++;
    end
    for (int unsigned r = 0; r < NumRouters; r++) begin
      my_x = CoordW'(ori_pkg::coord_x(CfgXy, r));
      my_y = CoordW'(ori_pkg::coord_y(CfgXy, r));
      for (int unsigned d = 0; d < (1 << NodeW); d++) begin
        dst = NodeW'(d);
        #1ns;
        for (int unsigned o = 0; o < NumOrders; o++) begin
          for (int unsigned i = 0; i < NumPorts; i++) begin
            int exp;
            int got;
            exp = ori_model_dpi_pkg::ori_model_route(int'(4 + o), int'(r), int'(i), int'(d));
            got = -1;
            for (int unsigned p = 0; p < NumPorts; p++) if (port[o][i][p]) got = int'(p);
            checks++;
            if ((exp < 0) != err[o][i] || (exp >= 0 && port[o][i] != NumPorts'(1) << exp)) begin
              errors++;
              $error("order %s router %0d input %0d dst %0d: port %b err %0b, model %0d",
                     o == 0 ? "XY" : "YX", r, i, d, port[o][i], err[o][i], exp);
            end
            if (exp < 0) continue;
            for (int unsigned v = 0; v < NumVc; v++) begin
              int unsigned got_vc;
              int          exp_sub;
              got_vc = ori_pkg::out_vc(
                  order_cfg(
                      o
                  ),
                  ori_pkg::coord_x(
                      CfgXy, r
                  ),
                  ori_pkg::coord_y(
                      CfgXy, r
                  ),
                  ori_pkg::port_e'(i),
                  v,
                  ori_pkg::port_e'(exp)
              );
              exp_sub = ori_model_dpi_pkg::ori_model_out_subvc(
                  int'(4 + o), int'(r), int'(i), int'(ori_pkg::vc_sub(CfgXy, v)), int'(d));
              checks++;
              if (exp_sub < 0 || got_vc != ori_pkg::vc_of(
                      CfgXy, ori_pkg::vc_class(CfgXy, v), 32'(exp_sub)
                  )) begin
                errors++;
                $error("order %s router %0d input %0d dst %0d VC %0d: out VC %0d, model sub-VC %0d",
                       o == 0 ? "XY" : "YX", r, i, d, v, got_vc, exp_sub);
              end
            end
          end
        end
      end
    end
    $display("route unit: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
