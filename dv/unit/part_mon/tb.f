-F rtl/common.f
rtl/ahn_part_mon.sv
dv/unit/part_mon/tb_part_mon.sv
