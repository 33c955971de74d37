--timescale 1ns/1ps
-f dv/tb/cdc/cdc_fifo_tb.f
-GWrPeriodPs=10000
-GRdPeriodPs=2000
-GWrMhz=100
-GRdMhz=500
--top-module tb
