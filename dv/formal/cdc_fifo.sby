# ori_cdc_fifo: properties of ori_cdc_fifo_sva_chk in the harness ori_cdc_fifo_fv, with two
# free clocks (multiclock), Depth 8, 2-bit data.
#   ptr   pointer, occupancy and flag properties; PDR (unbounded).
#   data  tracked words, with the properties of task ptr as assumptions; k-induction (smtbmc
#         with yices), depth 20.
[tasks]
ptr
data

[options]
mode prove
timeout 1200
multiclock on
data: depth 20

[engines]
ptr: abc pdr
data: smtbmc yices

[script]
ptr: read_slang -D FORMAL ori_cdc_fifo.sv ori_sync.sv ori_tech_sync.sv ori_cdc_fifo_sva_chk.sv ori_cdc_fifo_fv.sv --top ori_cdc_fifo_fv -G Depth=8 -G DataW=2
data: read_slang -D FORMAL -D ORI_FV_CDC_DATA ori_cdc_fifo.sv ori_sync.sv ori_tech_sync.sv ori_cdc_fifo_sva_chk.sv ori_cdc_fifo_fv.sv --top ori_cdc_fifo_fv -G Depth=8 -G DataW=2
prep -top ori_cdc_fifo_fv

[files]
../../rtl/include/ori_assert.svh
../../rtl/tech/ori_tech_sync.sv
../../rtl/common/ori_sync.sv
../../rtl/cdc/ori_cdc_fifo.sv
ori_fv_prop.svh
ori_cdc_fifo_sva_chk.sv
ori_cdc_fifo_fv.sv
