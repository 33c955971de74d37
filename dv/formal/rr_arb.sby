# ori_rr_arb: properties of ori_rr_arb_sva_chk in the harness ori_rr_arb_fv, proved by PDR
# (unbounded) for four configurations (NumReq / NumLevels): 1/1, 4/1, 8/1, 5/3.
[tasks]
n1_l1
n4_l1
n8_l1
n5_l3

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
n1_l1: read_slang -D FORMAL ori_rr_arb.sv ori_rr_arb_sva_chk.sv ori_rr_arb_fv.sv --top ori_rr_arb_fv -G NumReq=1 -G NumLevels=1
n4_l1: read_slang -D FORMAL ori_rr_arb.sv ori_rr_arb_sva_chk.sv ori_rr_arb_fv.sv --top ori_rr_arb_fv -G NumReq=4 -G NumLevels=1
n8_l1: read_slang -D FORMAL ori_rr_arb.sv ori_rr_arb_sva_chk.sv ori_rr_arb_fv.sv --top ori_rr_arb_fv -G NumReq=8 -G NumLevels=1
n5_l3: read_slang -D FORMAL ori_rr_arb.sv ori_rr_arb_sva_chk.sv ori_rr_arb_fv.sv --top ori_rr_arb_fv -G NumReq=5 -G NumLevels=3
prep -top ori_rr_arb_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/common/ori_rr_arb.sv
ori_fv_prop.svh
ori_rr_arb_sva_chk.sv
ori_rr_arb_fv.sv
