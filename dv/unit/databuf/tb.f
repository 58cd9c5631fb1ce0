-F rtl/common.f
rtl/ahn_databuf.sv
dv/unit/databuf/tb_databuf.sv
