# ori_fifo: properties of ori_fifo_sva_chk in the harness ori_fifo_fv, proved by PDR
# (unbounded) for three depths, 2-bit data.
[tasks]
d1
d3
d4

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
d1: read_slang -D FORMAL ori_pkg.sv ori_fifo.sv ori_fifo_sva_chk.sv ori_fifo_fv.sv --top ori_fifo_fv -G Depth=1
d3: read_slang -D FORMAL ori_pkg.sv ori_fifo.sv ori_fifo_sva_chk.sv ori_fifo_fv.sv --top ori_fifo_fv -G Depth=3
d4: read_slang -D FORMAL ori_pkg.sv ori_fifo.sv ori_fifo_sva_chk.sv ori_fifo_fv.sv --top ori_fifo_fv -G Depth=4
prep -top ori_fifo_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/pkg/ori_pkg.sv
../../rtl/common/ori_fifo.sv
ori_fv_prop.svh
ori_fifo_sva_chk.sv
ori_fifo_fv.sv
