rtl/bfa_pkg.sv
rtl/bfa_mem_pkg.sv
rtl/bfa_prefix_add.sv
rtl/bfa_atomic_alu.sv
dv/unit/alu/tb_bfa_atomic_alu.sv
