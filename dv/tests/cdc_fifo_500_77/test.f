--timescale 1ns/1ps
-f dv/tb/cdc/cdc_fifo_tb.f
--top-module tb
