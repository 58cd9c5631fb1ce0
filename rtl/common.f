ahn_pkg.sv
ahn_fifo.sv
ahn_ram_1p.sv
ahn_ram_1r1w.sv
