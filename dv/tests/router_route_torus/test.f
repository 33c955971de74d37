--timescale 1ns/1ps
-f rtl/pkg/pkg.f
-f rtl/tech/tech.f
-f rtl/common/common.f
-f rtl/router/router.f
dv/common/ori_model_dpi_pkg.sv
dv/tb/route/tb.sv
dv/model/ori_model.cpp
dv/model/ori_model_dpi.cpp
-CFLAGS -I$(ORI_ROOT)/dv/model
--top-module tb
