ahn_pkg.sv
