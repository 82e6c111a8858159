rtl/bfa_pkg.sv
rtl/bfa_barrier.sv
dv/unit/barrier/tb_bfa_barrier.sv
dv/unit/barrier/tb_bfa_barrier_peer.sv
