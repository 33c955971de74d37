--timescale 1ns/1ps
-f dv/tb/common/cell_tb.f
dv/common/ori_model_axi5_dpi_pkg.sv
dv/model/ori_model_axi5.cpp
dv/model/ori_model_axi5_dpi.cpp
dv/tests/axi5_parity_cells/tb.sv
--top-module tb
