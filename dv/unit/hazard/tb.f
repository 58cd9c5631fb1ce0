-F rtl/common.f
rtl/ahn_hazard.sv
dv/unit/hazard/tb_hazard.sv
