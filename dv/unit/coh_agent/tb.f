rtl/bfa_pkg.sv
rtl/bfa_ram_1r1w.sv
rtl/bfa_fifo.sv
rtl/bfa_snoop_intake.sv
rtl/bfa_coh_agent.sv
-f dv/models/models.f
dv/unit/coh_agent/tb_bfa_coh_agent.sv
