--timescale 1ns/1ps
-f dv/tb/cdc/cdc_axi_tb.f
dv/tb/cdc/tb_cdc_quiesce.sv
-GEpIsManager=0
--top-module tb
