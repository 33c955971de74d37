+incdir+dv/tb/link_retry
+incdir+dv/formal
dv/formal/ori_link_pre_sva_chk.sv
dv/formal/ori_link_sender_sva_chk.sv
dv/formal/ori_link_receiver_sva_chk.sv
dv/common/ori_model_link_dpi_pkg.sv
dv/tb/common/ori_tb_util_pkg.sv
dv/tb/common/ori_tb_error_count.cpp
dv/tb/link_retry/ori_lr_cfg_pkg.sv
dv/tb/link_retry/ori_lr_if.sv
dv/tb/link_retry/ori_lr_tb_pkg.sv
dv/tb/link_retry/tb.sv
