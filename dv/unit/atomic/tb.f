-F rtl/common.f
-F rtl/atomic.f
dv/unit/atomic/atomic_ref.c
dv/unit/atomic/tb_atomic.sv
