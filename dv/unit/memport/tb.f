-F rtl/common.f
rtl/ahn_mem_err.sv
rtl/ahn_mem_age.sv
rtl/ahn_mem_queue.sv
rtl/ahn_bwreg_level.sv
rtl/ahn_bwreg_token.sv
rtl/ahn_bwreg.sv
rtl/ahn_mem_sched.sv
rtl/ahn_memport_mesh.sv
dv/unit/memport/tb_memport.sv
