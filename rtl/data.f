ahn_snoop_pkg.sv
ahn_snoop_match.sv
ahn_snoop_fold.sv
ahn_snoop_done.sv
ahn_snoop_issue.sv
ahn_snoop.sv
ahn_databuf_masks.sv
ahn_databuf_merge.sv
ahn_databuf_send.sv
ahn_databuf.sv
ahn_mem_err.sv
ahn_mem_age.sv
ahn_mem_queue.sv
ahn_bwreg_level.sv
ahn_bwreg_token.sv
ahn_bwreg.sv
ahn_mem_sched.sv
ahn_memport_mesh.sv
ahn_memport_axi_read.sv
ahn_memport_axi.sv
ahn_mem_side.sv
ahn_part_mon.sv
