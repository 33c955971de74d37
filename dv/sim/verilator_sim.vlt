`verilator_config
// Control file of the sensor-hub top-level builds of Verilator (their test.f names it).
//
// Inlining. By default Verilator inlines every module into its parent, so that each of the
// fabric's routers, network interfaces and status nodes is compiled once per instance. The
// rules below keep the router, its units, the network interfaces and their units, the
// clock-domain crossings and the status nodes as modules: instances with equal parameters then
// share one generated class, compiled once. Positions are strap inputs, not parameters
// (integration guide, "Partitions and straps"), so router nodes of one port set and endpoint
// kind, and NIs of one endpoint kind, are one class; the assertions of each instance are still
// generated per instance.
// Measured on a shared machine. Sensor-hub top-level build (top_hub's test.f): 86.7 MB of C++
// and 522 CPU-s (Verilator and C++ together) before; with these rules 65.6 MB and 212 CPU-s
// (Verilator 60, C++ 152); top_hub then simulates in 21.7 instead of 13.4 CPU-s (39.8 instead
// of 31.3 with distinct endpoint clock phases), which the build saving repays. Edge top-level
// build (top_random_edge's test.f): 235 MB of C++ before, 168 MB with these rules, but the C++
// compile only went from 1,054 to 1,028 CPU-s, which does not repay the slower simulation; the
// edge builds do not use this file. With the position straps, the same test.f with this file
// (C++ generated, not compiled): 188 MB of C++ instead of 282 MB inlined, 9 router classes for
// 16 routers; its compile and simulation were not measured.
no_inline -module "ori_router"
no_inline -module "ori_router_input"
no_inline -module "ori_router_output"
no_inline -module "ori_router_vc_buf"
no_inline -module "ori_router_pl_check"
no_inline -module "ori_router_sw_alloc"
no_inline -module "ori_router_vc_alloc"
no_inline -module "ori_router_route"
no_inline -module "ori_router_route_tbl"
no_inline -module "ori_noc_node"
no_inline -module "ori_noc_router_node"
no_inline -module "ori_noc_ni"
no_inline -module "ori_ni_mi"
no_inline -module "ori_ni_si"
no_inline -module "ori_ni_flit_port"
no_inline -module "ori_axi_cdc"
no_inline -module "ori_err_log"
no_inline -module "ori_cnt_node"
no_inline -module "ori_chain_stop"
no_inline -module "ori_cdc_fifo"
no_inline -module "ori_link_rx"
no_inline -module "ori_ni_eject"
no_inline -module "ori_ni_inject"
no_inline -module "ori_ni_mi_check"
no_inline -module "ori_ni_mi_decode"
no_inline -module "ori_ni_mi_events"
no_inline -module "ori_ni_mi_local_rsp"
no_inline -module "ori_ni_mi_perf"
no_inline -module "ori_ni_mi_quiesce"
no_inline -module "ori_ni_mi_rbuf"
no_inline -module "ori_ni_mi_req_front"
no_inline -module "ori_ni_mi_req_pack"
no_inline -module "ori_ni_mi_resv"
no_inline -module "ori_ni_mi_rsp_merge"
no_inline -module "ori_ni_mi_rsp_path"
no_inline -module "ori_ni_mi_rsp_queue"
no_inline -module "ori_ni_mi_rsp_unpack"
no_inline -module "ori_ni_mi_tags"
no_inline -module "ori_ni_mi_timeout"
no_inline -module "ori_ni_mi_tx"
no_inline -module "ori_ni_mi_w_pack"
no_inline -module "ori_ni_mi_wbuf"
no_inline -module "ori_ni_mi_wpath"
no_inline -module "ori_ni_si_btrack"
no_inline -module "ori_ni_si_ctrl"
no_inline -module "ori_ni_si_issue"
no_inline -module "ori_ni_si_lite"
no_inline -module "ori_ni_si_lite_split"
no_inline -module "ori_ni_si_rbuf"
no_inline -module "ori_ni_si_req_unpack"
no_inline -module "ori_ni_si_rsp_pack"
no_inline -module "ori_ni_si_rtrack"
no_inline -module "ori_ni_si_timer"
no_inline -module "ori_ni_si_w_unpack"
no_inline -module "ori_ni_si_wstore"
no_inline -module "ori_cnt_acc"
no_inline -module "ori_err_log_cap"
no_inline -module "ori_err_log_cnt"
no_inline -module "ori_err_log_inj"
