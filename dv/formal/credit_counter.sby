# ori_credit_counter: properties of ori_credit_counter_sva_chk in the harness
# ori_credit_counter_fv, proved by k-induction (smtbmc with yices) for three depths.
[tasks]
d1
d6
d8

[options]
mode prove
timeout 1200
depth 4

[engines]
smtbmc yices

[script]
d1: read_slang -D FORMAL ori_credit_counter.sv ori_credit_counter_sva_chk.sv ori_credit_counter_fv.sv --top ori_credit_counter_fv -G Depth=1
d6: read_slang -D FORMAL ori_credit_counter.sv ori_credit_counter_sva_chk.sv ori_credit_counter_fv.sv --top ori_credit_counter_fv -G Depth=6
d8: read_slang -D FORMAL ori_credit_counter.sv ori_credit_counter_sva_chk.sv ori_credit_counter_fv.sv --top ori_credit_counter_fv -G Depth=8
prep -top ori_credit_counter_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/common/ori_credit_counter.sv
ori_fv_prop.svh
ori_credit_counter_sva_chk.sv
ori_credit_counter_fv.sv
