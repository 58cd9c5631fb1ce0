-F rtl/common.f
rtl/ahn_regs.sv
dv/unit/regs/tb_regs_map.cpp
dv/unit/regs/tb_regs.sv
