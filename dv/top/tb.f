-f rtl/bfa.f
-f dv/models/models.f
+incdir+dv/top
dv/top/bfa_axi_bus.sv
dv/top/bfa_coh_bus.sv
dv/top/bfa_apb_bus.sv
dv/top/bfa_unit_bus.sv
dv/top/sync_probe_if.sv
dv/top/bfa_tb_pkg.sv
dv/top/bfa_tb_checker.sv
dv/top/sync_probe.sv
dv/top/tb_top.sv
dv/top/tb_bfa_tb_checker.sv
