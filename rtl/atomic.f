ahn_atomic_pkg.sv
ahn_operand_store.sv
ahn_atomic.sv
ahn_atomic_path.sv
