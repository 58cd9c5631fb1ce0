ahn_hazard.sv
ahn_regs.sv
