+define+GATE_LEVEL
-f rtl/bfa.f
-f dv/models/models.f
+incdir+dv/top
+incdir+dv/dual
dv/top/bfa_axi_bus.sv
dv/top/bfa_coh_bus.sv
dv/top/bfa_apb_bus.sv
dv/top/bfa_unit_bus.sv
dv/top/sync_probe_if.sv
dv/top/bfa_tb_pkg.sv
dv/top/bfa_tb_checker.sv
dv/dual/dual_link_if.sv
dv/dual/dual_tb_pkg.sv
dv/dual/dual_link_adapter.sv
dv/dual/dual_link_checker.sv
dv/dual/tb_dual.sv
