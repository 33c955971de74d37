--timescale 1ns/1ps
-f dv/tb/cdc/cdc_fifo_tb.f
-GWrPeriodPs=3004
-GRdPeriodPs=2000
-GWrMhz=333
-GRdMhz=500
--top-module tb
