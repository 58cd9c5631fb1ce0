ahn_pkg.sv
ahn_fifo.sv
