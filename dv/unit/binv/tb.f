-F rtl/common.f
rtl/ahn_binv.sv
dv/unit/binv/tb_binv.sv
