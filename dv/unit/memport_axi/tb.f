-F rtl/common.f
rtl/ahn_mem_err.sv
rtl/ahn_mem_age.sv
rtl/ahn_mem_queue.sv
rtl/ahn_bwreg_level.sv
rtl/ahn_bwreg_token.sv
rtl/ahn_bwreg.sv
rtl/ahn_mem_sched.sv
rtl/ahn_memport_axi_read.sv
rtl/ahn_memport_axi.sv
rtl/ahn_databuf_masks.sv
rtl/ahn_databuf_merge.sv
rtl/ahn_databuf_send.sv
rtl/ahn_databuf.sv
dv/unit/memport_axi/tb_memport_axi.sv
