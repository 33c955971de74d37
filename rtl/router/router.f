rtl/router/ori_router_route.sv
rtl/router/ori_router_route_tbl.sv
rtl/router/ori_router_vc_buf.sv
rtl/router/ori_router_pl_check.sv
rtl/router/ori_router_input.sv
rtl/router/ori_router_vc_alloc.sv
rtl/router/ori_router_sw_alloc.sv
rtl/router/ori_router_output.sv
rtl/router/ori_router.sv
