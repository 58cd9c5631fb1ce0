-F rtl/ahn.f
+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
dv/cmodel/ahn_cmodel.c
