rtl/bfa_pkg.sv
rtl/bfa_mem_pkg.sv
dv/unit/mem_pipe/mem_model_pkg.sv
rtl/bfa_ram_1r1w.sv
-f dv/models/models.f
rtl/bfa_age_pick.sv
rtl/bfa_arrival_arbiter.sv
rtl/bfa_rotate_pick.sv
rtl/bfa_dispatch.sv
rtl/bfa_line_tracker.sv
rtl/bfa_op_table.sv
rtl/bfa_line_store.sv
rtl/bfa_issue.sv
rtl/bfa_prefix_add.sv
rtl/bfa_atomic_alu.sv
rtl/bfa_execute.sv
rtl/bfa_mem_tables.sv
rtl/bfa_mem_pipe.sv
dv/unit/mem_pipe/tb_bfa_mem_pipe.sv
dv/unit/mem_pipe/tb_bfa_mem_pipe_small.sv
