--timescale 1ns/1ps
-f dv/tb/cdc/cdc_axi_tb.f
dv/tb/cdc/tb_cdc_axi.sv
-GEpIsManager=1
-GEpPeriodPs=2500
-GNocPeriodPs=2000
--top-module tb
