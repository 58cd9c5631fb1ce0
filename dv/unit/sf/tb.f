--timescale 1ns/1ps
-F rtl/common.f
-F rtl/filter.f
+incdir+dv/unit/sf
dv/unit/sf/sf_model_pkg.sv
dv/unit/sf/tb_sf.sv
