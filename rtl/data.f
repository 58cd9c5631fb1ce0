ahn_snoop.sv
ahn_databuf.sv
ahn_mem_queue.sv
ahn_memport_mesh.sv
