+define+GATE_LEVEL
+incdir+dv/top
dv/top/bfa_axi_bus.sv
dv/top/bfa_coh_bus.sv
dv/top/bfa_apb_bus.sv
dv/top/bfa_unit_bus.sv
dv/top/sync_probe_if.sv
dv/top/bfa_tb_pkg.sv
dv/top/bfa_tb_checker.sv
dv/top/tb_top.sv
