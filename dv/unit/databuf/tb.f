-F rtl/common.f
-F rtl/atomic.f
rtl/ahn_databuf_masks.sv
rtl/ahn_databuf_merge.sv
rtl/ahn_databuf_send.sv
rtl/ahn_databuf.sv
dv/unit/atomic/atomic_ref.c
dv/unit/databuf/tb_databuf.sv
