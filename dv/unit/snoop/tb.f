-F rtl/common.f
rtl/ahn_snoop.sv
dv/unit/snoop/tb_snoop.sv
