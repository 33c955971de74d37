--timescale 1ns/1ps
-f dv/tb/cdc/cdc_fifo_tb.f
-GWrPeriodPs=2000
-GRdPeriodPs=2500
-GWrMhz=500
-GRdMhz=400
--top-module tb
