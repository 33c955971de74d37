# ori_link_sender: properties of ori_link_sender_sva_chk in the harness ori_link_sender_fv,
# proved by k-induction (smtbmc with yices): sensor hub with Lookahead 1 (as at an NI
# injection port), edge fabric with Lookahead 2 (as at a router output).
[tasks]
hub_l1
edge_l2

[options]
mode prove
timeout 1200
depth 4

[engines]
smtbmc yices

[script]
hub_l1: read_slang -D FORMAL +incdir+. ori_pkg.sv ori_cfg_pkg.sv ori_route_tbl_pkg.sv ori_secded_enc.sv ori_secded_dec.sv ori_link_pre_det.sv ori_link_sender.sv ori_link_sender_sva_chk.sv ori_link_sender_fv.sv --top ori_link_sender_fv -G CfgIdx=2 -G Lookahead=1
edge_l2: read_slang -D FORMAL +incdir+. ori_pkg.sv ori_cfg_pkg.sv ori_route_tbl_pkg.sv ori_secded_enc.sv ori_secded_dec.sv ori_link_pre_det.sv ori_link_sender.sv ori_link_sender_sva_chk.sv ori_link_sender_fv.sv --top ori_link_sender_fv -G CfgIdx=0 -G Lookahead=2
prep -top ori_link_sender_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/include/ori_typedef.svh
../../rtl/pkg/ori_pkg.sv
../../rtl/pkg/ori_cfg_pkg.sv
../../rtl/pkg/ori_route_tbl_pkg.sv
../../rtl/common/ori_secded_enc.sv
../../rtl/common/ori_secded_dec.sv
../../rtl/common/ori_link_pre_det.sv
../../rtl/common/ori_link_sender.sv
ori_fv_prop.svh
ori_link_code.svh
ori_link_sender_sva_chk.sv
ori_link_sender_fv.sv
