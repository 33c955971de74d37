rtl/rel/ori_rel_pkg.sv
rtl/rel/ori_err_log_cnt.sv
rtl/rel/ori_err_log_cap.sv
rtl/rel/ori_err_log_inj.sv
rtl/rel/ori_err_log.sv
rtl/rel/ori_link_log_inj.sv
rtl/rel/ori_link_log.sv
rtl/rel/ori_cnt_acc.sv
rtl/rel/ori_cnt_max.sv
rtl/rel/ori_cnt_node.sv
