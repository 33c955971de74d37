rtl/ni/ori_ni_mi_check.sv
rtl/ni/ori_ni_mi_decode.sv
rtl/ni/ori_ni_mi_req_front.sv
rtl/ni/ori_ni_mi_timeout.sv
rtl/ni/ori_ni_mi_tags.sv
rtl/ni/ori_ni_mi_resv.sv
rtl/ni/ori_ni_mi_issue.sv
rtl/ni/ori_ni_mi_req_pack.sv
rtl/ni/ori_ni_mi_wbuf.sv
rtl/ni/ori_ni_mi_w_pack.sv
rtl/ni/ori_ni_mi_wpath.sv
rtl/ni/ori_ni_mi_tx.sv
rtl/ni/ori_ni_mi_local_rsp.sv
rtl/ni/ori_ni_mi_rsp_unpack.sv
rtl/ni/ori_ni_mi_rbuf.sv
rtl/ni/ori_ni_mi_rsp_queue.sv
rtl/ni/ori_ni_mi_rsp_merge.sv
rtl/ni/ori_ni_mi_rsp_path.sv
rtl/ni/ori_ni_mi_events.sv
rtl/ni/ori_ni_mi_perf.sv
rtl/ni/ori_ni_mi_quiesce.sv
rtl/ni/ori_ni_mi.sv
