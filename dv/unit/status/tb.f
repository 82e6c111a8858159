rtl/bfa_pkg.sv
rtl/bfa_thread_status.sv
dv/unit/status/tb_bfa_thread_status.sv
