rtl/top/ori_edge_types_pkg.sv
rtl/top/ori_hub_types_pkg.sv
rtl/top/ori_torus_types_pkg.sv
rtl/top/ori_ni_gate.sv
rtl/top/ori_noc_ni.sv
rtl/top/ori_noc_router_node.sv
rtl/top/ori_noc_cfg.sv
rtl/top/ori_noc_node.sv
rtl/top/ori_noc.sv
rtl/top/ori_noc_edge.sv
rtl/top/ori_noc_hub.sv
rtl/top/ori_noc_torus.sv
