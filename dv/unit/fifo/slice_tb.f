rtl/bfa_reg_slice.sv
dv/unit/fifo/tb_bfa_reg_slice.sv
