# ori_link_receiver: properties of ori_link_receiver_sva_chk in the harness
# ori_link_receiver_fv (sensor hub with link_retry = 1), proved by k-induction (smtbmc with
# yices).
[tasks]
hub

[options]
mode prove
timeout 1200
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL +incdir+. ori_pkg.sv ori_cfg_pkg.sv ori_route_tbl_pkg.sv ori_secded_enc.sv ori_secded_dec.sv ori_link_receiver.sv ori_link_receiver_sva_chk.sv ori_link_receiver_fv.sv --top ori_link_receiver_fv
prep -top ori_link_receiver_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/include/ori_typedef.svh
../../rtl/pkg/ori_pkg.sv
../../rtl/pkg/ori_cfg_pkg.sv
../../rtl/pkg/ori_route_tbl_pkg.sv
../../rtl/common/ori_secded_enc.sv
../../rtl/common/ori_secded_dec.sv
../../rtl/common/ori_link_receiver.sv
ori_fv_prop.svh
ori_link_code.svh
ori_link_receiver_sva_chk.sv
ori_link_receiver_fv.sv
