# ori_link_pre_det: PreDetRule of ori_link_pre_sva_chk in the harness ori_link_pre_det_fv
# (a unit without state: depth 2, a step after the reset of the first cycle, decides it), edge
# fabric (64-bit payload) and sensor hub (32-bit payload).
[tasks]
edge
hub

[options]
mode prove
timeout 1200
depth 2

[engines]
smtbmc yices

[script]
edge: read_slang -D FORMAL +incdir+. ori_pkg.sv ori_cfg_pkg.sv ori_route_tbl_pkg.sv ori_secded_dec.sv ori_link_pre_det.sv ori_link_pre_sva_chk.sv ori_link_pre_det_fv.sv --top ori_link_pre_det_fv -G CfgIdx=0
hub: read_slang -D FORMAL +incdir+. ori_pkg.sv ori_cfg_pkg.sv ori_route_tbl_pkg.sv ori_secded_dec.sv ori_link_pre_det.sv ori_link_pre_sva_chk.sv ori_link_pre_det_fv.sv --top ori_link_pre_det_fv -G CfgIdx=2
prep -top ori_link_pre_det_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/include/ori_typedef.svh
../../rtl/pkg/ori_pkg.sv
../../rtl/pkg/ori_cfg_pkg.sv
../../rtl/pkg/ori_route_tbl_pkg.sv
../../rtl/common/ori_secded_dec.sv
../../rtl/common/ori_link_pre_det.sv
ori_fv_prop.svh
ori_link_code.svh
ori_link_pre_sva_chk.sv
ori_link_pre_det_fv.sv
