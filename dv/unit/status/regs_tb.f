rtl/bfa_pkg.sv
rtl/bfa_regs.sv
dv/unit/status/tb_bfa_regs_peer.sv
