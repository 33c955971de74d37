rtl/ni/ori_ni_si_req_unpack.sv
rtl/ni/ori_ni_si_wstore.sv
rtl/ni/ori_ni_si_w_unpack.sv
rtl/ni/ori_ni_si_issue.sv
rtl/ni/ori_ni_si_timer.sv
rtl/ni/ori_ni_si_btrack.sv
rtl/ni/ori_ni_si_rtrack.sv
rtl/ni/ori_ni_si_rbuf.sv
rtl/ni/ori_ni_si_rsp_pack.sv
rtl/ni/ori_ni_si_ctrl.sv
rtl/ni/ori_ni_si_lite_split.sv
rtl/ni/ori_ni_si_lite.sv
rtl/ni/ori_ni_si.sv
